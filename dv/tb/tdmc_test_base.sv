// ============================================================================
// tdmc_test_base.sv : base class of every top-level test
// ============================================================================

// A test is dv/tests/tdmc_test_<name>.sv holding class tdmc_test_<name>,
// selected with +TEST=<name>. The testbench calls run after power-on and
// passes the test when run returns with every check clean.
virtual class tdmc_test_base;

  tdmc_tb_env env;

  function new(tdmc_tb_env test_env);
    env = test_env;
  endfunction

  pure virtual task run();

endclass
