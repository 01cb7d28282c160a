// Base class of every ACL test.

virtual class jt_acl_test_base;
  jt_acl_env env;

  function new(jt_acl_env env);
    this.env = env;
  endfunction

  pure virtual task run();

  function int plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Fails the test when a figure it relies on was not reached.
  function void require(bit condition, string message);
    if (!condition) env.fail(message);
  endfunction
endclass
