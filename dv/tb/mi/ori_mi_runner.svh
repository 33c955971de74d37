// ori_mi_runner: picks the MI test named by +mi_test= (default random), runs it and checks
// the event counts of ori_ni_ctl_if against the scoreboard: DECERR events equal the DECERR
// transactions and protocol-error events the illegal bursts plus WLAST mismatches (unless the
// test clears check_counts); with quiet_events no discard, timeout, late_drop or lost_rsp
// event may occur. Returns the number of failed checks (test, bench and these).
// Tests: random, directed, stream, reset, timeout, region, lost_rsp, split_r, timeout_off,
// wlast, rready, quiesce, pages, stray.
class ori_mi_runner;

  ori_mi_env            env;
  virtual ori_ni_ctl_if ctl;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    this.env = env;
    this.ctl = ctl;
  endfunction

  function ori_mi_base_test make(string name);
    ori_mi_random_test      t_random;
    ori_mi_directed_test    t_directed;
    ori_mi_stream_test      t_stream;
    ori_mi_reset_test       t_reset;
    ori_mi_timeout_test     t_timeout;
    ori_mi_region_test      t_region;
    ori_mi_lost_rsp_test    t_lost_rsp;
    ori_mi_split_r_test     t_split_r;
    ori_mi_timeout_off_test t_timeout_off;
    ori_mi_wlast_test       t_wlast;
    ori_mi_rready_test      t_rready;
    ori_mi_quiesce_test     t_quiesce;
    ori_mi_page_test        t_pages;
    ori_mi_stray_test       t_stray;
    case (name)
      "random": begin
        t_random = new(env, ctl);
        return t_random;
      end
      "directed": begin
        t_directed = new(env, ctl);
        return t_directed;
      end
      "stream": begin
        t_stream = new(env, ctl);
        return t_stream;
      end
      "reset": begin
        t_reset = new(env, ctl);
        return t_reset;
      end
      "timeout": begin
        t_timeout = new(env, ctl);
        return t_timeout;
      end
      "region": begin
        t_region = new(env, ctl);
        return t_region;
      end
      "lost_rsp": begin
        t_lost_rsp = new(env, ctl);
        return t_lost_rsp;
      end
      "split_r": begin
        t_split_r = new(env, ctl);
        return t_split_r;
      end
      "timeout_off": begin
        t_timeout_off = new(env, ctl);
        return t_timeout_off;
      end
      "wlast": begin
        t_wlast = new(env, ctl);
        return t_wlast;
      end
      "rready": begin
        t_rready = new(env, ctl);
        return t_rready;
      end
      "quiesce": begin
        t_quiesce = new(env, ctl);
        return t_quiesce;
      end
      "pages": begin
        t_pages = new(env, ctl);
        return t_pages;
      end
      "stray": begin
        t_stray = new(env, ctl);
        return t_stray;
      end
      default: return null;
    endcase
  endfunction

  task automatic run(output int unsigned errs);
    ori_mi_base_test test;
    string           name;
    if (!$value$plusargs("mi_test=%s", name)) name = "random";
    test = make(name);
    if (test == null) $fatal(1, "unknown +mi_test=%s", name);
    test.run();
    errs = test.errors + env.errors();
    if (env.mi_axi5) begin
      $display("axi5: RDATACHK checked in %0d cycles, %0d wrong; %0d R beats with RPOISON",
               env.mon.chk_cycles, env.mon.chk_errors, env.sb.n_rpoison);
      if (env.emu.poison_r_pct != 0 && env.sb.n_rpoison == 0) begin
        $error("axi5: poisoned R beats injected but none checked with RPOISON");
        errs++;
      end
      if (env.mon.chk_cycles == 0 && env.mon.n_r != 0) begin
        $error("axi5: R beats seen but RDATACHK never checked");
        errs++;
      end
    end
    $display("events: proto_err %0d decerr %0d poison_rsp %0d discard %0d", ctl.n_proto,
             ctl.n_decerr, ctl.n_poison, ctl.n_discard);
    $display("events: timeout %0d late_drop %0d lost_rsp %0d", ctl.n_timeout, ctl.n_late_drop,
             ctl.n_lost_rsp);
    if (test.check_counts) begin
      if (ctl.n_decerr != env.sb.n_decerr) begin
        $error("%0d DECERR events, %0d DECERR transactions", ctl.n_decerr, env.sb.n_decerr);
        errs++;
      end
      if (ctl.n_proto != env.sb.n_slverr + env.sb.n_wlast_bad) begin
        $error("%0d protocol-error events, %0d illegal bursts and %0d WLAST mismatches",
               ctl.n_proto, env.sb.n_slverr, env.sb.n_wlast_bad);
        errs++;
      end
    end
    if (test.quiet_events) begin
      if (ctl.n_discard != 0 || ctl.n_timeout != 0 || ctl.n_late_drop != 0 ||
          ctl.n_lost_rsp != 0) begin
        $error("%0d discard, %0d timeout, %0d late_drop and %0d lost_rsp events, none expected",
               ctl.n_discard, ctl.n_timeout, ctl.n_late_drop, ctl.n_lost_rsp);
        errs++;
      end
    end
  endtask

endclass
