// Test lookup by name over every test file of the build.

function automatic jt_acl_test_base jt_acl_test_create_any(string name, jt_acl_env env);
  jt_acl_test_base test = jt_acl_test_create(name, env);
  if (test == null) test = jt_acl_basic_test_create(name, env);
  if (test == null) test = jt_acl_edit_test_create(name, env);
  if (test == null) test = jt_acl_limit_test_create(name, env);
  if (test == null) test = jt_acl_probe_test_create(name, env);
  if (test == null) test = jt_acl_cover_test_create(name, env);
  if (test == null) test = jt_acl_reset_test_create(name, env);
  return test;
endfunction
