// Test lookup by name over every test file of the build.

function automatic jt_shp_test_base jt_shp_test_create_any(string name, jt_shp_env env);
  jt_shp_test_base test = jt_shp_random_test_create(name, env);
  if (test == null) test = jt_shp_basic_test_create(name, env);
  if (test == null) test = jt_shp_directed_test_create(name, env);
  if (test == null) test = jt_shp_stress_test_create(name, env);
  if (test == null) test = jt_shp_check_test_create(name, env);
  if (test == null) test = jt_shp_refill_test_create(name, env);
  if (test == null) test = jt_shp_held_test_create(name, env);
  return test;
endfunction
