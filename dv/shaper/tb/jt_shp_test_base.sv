// Base class of every shaper test.

virtual class jt_shp_test_base;
  jt_shp_env env;

  function new(jt_shp_env env);
    this.env = env;
  endfunction

  pure virtual task run();

  function int plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Hot queues spread over a hot node and the rest of the build.
  function void pick_hot(int count);
    env.qm.hot_queues.delete();
    env.qm.hot_node = $urandom_range(0, env.num_nodes - 1);
    repeat (count) env.qm.hot_queues.push_back($urandom_range(0, env.num_queues - 1));
  endfunction
endclass
