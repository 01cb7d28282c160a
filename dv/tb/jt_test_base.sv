// Base class of every top-level test.

virtual class jt_test_base;
  jt_env env;

  function new(jt_env env);
    this.env = env;
  endfunction

  pure virtual task run();
endclass
