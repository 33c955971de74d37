// ori_lr_test: base of the link-pair tests. Holds the environment and the test's name,
// snapshots of the design totals (mark / delta) and helpers:
//   inject(r, timeout)  queue an injection request and wait until it has fired its count
//   expect_delta(what, got, exp)  a test-level expectation on a total since the last mark
// run() starts the traffic and calls body(); the verdict is ori_lr_run_test's.
virtual class ori_lr_test;
  ori_lr_env       env;
  string           name;
  int              errors;
  longint unsigned m_retry;
  longint unsigned m_replay;
  longint unsigned m_rx     [8];
  longint unsigned m_tx     [8];
  longint unsigned m_corr;

  function new(ori_lr_env environment, string test_name);
    this.env    = environment;
    this.name   = test_name;
    this.errors = 0;
  endfunction

  pure virtual task body();

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  function void mark();
    m_retry  = env.d_retry;
    m_replay = env.d_replay;
    m_corr   = env.sb.corrected;
    for (int k = 0; k < 8; k++) begin
      m_rx[k] = env.d_rx_evt[k];
      m_tx[k] = env.d_tx_evt[k];
    end
  endfunction

  function longint unsigned rx_delta(int kind);
    return env.d_rx_evt[kind] - m_rx[kind];
  endfunction

  function longint unsigned tx_delta(int kind);
    return env.d_tx_evt[kind] - m_tx[kind];
  endfunction

  function void expect_delta(string what, longint unsigned got, longint unsigned exp);
    if (got != exp) fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endfunction

  task inject(ori_lr_inj_req r, int timeout = 2000);
    int waited;
    env.inj.add(r);
    waited = 0;
    while (!r.done() && waited < timeout) begin
      @(posedge env.vif.clk_i);
      waited++;
    end
    if (!r.done())
      fail($sformatf(
           "injection where %0d when %0d did not fire in %0d cycles", r.where, r.when, timeout));
  endtask

  function ori_tb_flit_pkg::cw_vec_t bit_mask(int unsigned b);
    return ori_tb_flit_pkg::cw_vec_t'(1) << b;
  endfunction

  function ori_tb_flit_pkg::cw_vec_t two_bits(int unsigned a, int unsigned b);
    return (ori_tb_flit_pkg::cw_vec_t'(1) << a) | (ori_tb_flit_pkg::cw_vec_t'(1) << b);
  endfunction

  task run();
    env.reset_dut(4);
    body();
    env.drain(20000, {name, " end"});
    env.report(name);
  endtask

endclass
