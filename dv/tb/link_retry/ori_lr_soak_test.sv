// ori_lr_soak_test (+test=soak, +cycles=N, default 40000): random error soak. Random packets
// on all VCs, random buffer holds (0 to 5 cycles) and discards (5 %), random wire flips on
// both directions (+fwd_pct, +bwd_pct, default 3 % of cycles each; forward 1 to 3 control
// bits or 1 to 2 header or payload bits, backward 1 to 3 bits), now and then a flit_flip_i
// or link_inj_i injection, and a reset under traffic in the middle. Every cycle is checked
// against the reference model; every flit delivered once and in order per VC; credits
// conserved whenever the link settles.
class ori_lr_soak_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  task phase(int cycles, int fwd_pct, int bwd_pct);
    ori_lr_inj_req r;
    env.inj.fwd_pct = fwd_pct;
    env.inj.bwd_pct = bwd_pct;
    for (int i = 0; i < cycles / 500; i++) begin
      env.src.auto_pct = $urandom_range(100, 5);
      env.src.idle_pct = $urandom_range(30);
      env.snk.set_hold(0, $urandom_range(5));
      env.snk.disc_pct = 5;
      if (env.inj.idle()) begin
        case ($urandom_range(
            3
        ))
          0:       r = new(LrFlipPl, LrAny, two_bits(0, 1 + $urandom_range(env.c.pl_cw_w - 2)));
          1:       r = new(LrFlipHdr, LrAny, bit_mask($urandom_range(env.c.hdr_cw_w - 1)));
          2:       r = new(LrInjFwd, LrAny, bit_mask($urandom_range(env.fwd_w - 1)));
          default: r = new(LrInjBwd, LrAny, bit_mask($urandom_range(env.bwd_w - 1)));
        endcase
        env.inj.add(r);
      end
      env.wait_cycles(500);
    end
  endtask

  virtual task body();
    int cycles;
    int fwd_pct;
    int bwd_pct;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("fwd_pct=%d", fwd_pct)) fwd_pct = 3;
    if (!$value$plusargs("bwd_pct=%d", bwd_pct)) bwd_pct = 3;
    phase(cycles / 2, fwd_pct, bwd_pct);
    $display("%s: reset under traffic at cycle %0d", name, env.cyc);
    env.reset_dut(3);
    phase(cycles / 2, fwd_pct, bwd_pct);
    $display("RESULT link_soak_%0d %0d retries, %0d replayed flits, %0d flits accepted",
             env.cfg_idx, env.d_retry, env.d_replay,
             env.sb.accepted[0] + env.sb.accepted[1] + env.sb.accepted[2]);
  endtask

endclass
