// ori_lr_run_test: picks the link-pair test by name (+test=), runs it and prints the verdict:
// TEST PASSED only with no bench error, no mismatch against the model, no scoreboard or sink
// error and no failed assertion or $error in the simulation.
task automatic ori_lr_run_test(ori_lr_env env, string test);
  ori_lr_test        t;
  ori_lr_single_test t_single;
  ori_lr_double_test t_double;
  ori_lr_ctrl_test   t_ctrl;
  ori_lr_burst_test  t_burst;
  ori_lr_replay_test t_replay;
  ori_lr_nack_test   t_nack;
  ori_lr_fail_test   t_fail;
  ori_lr_inject_test t_inject;
  ori_lr_soak_test   t_soak;
  int                errors;
  int                sim_errors;
  string             name;
  name = $sformatf("link_%s_cfg%0d_l%0d", test, env.cfg_idx, env.lookahead);
  case (test)
    "single": begin
      t_single = new(env, name);
      t        = t_single;
    end
    "double": begin
      t_double = new(env, name);
      t        = t_double;
    end
    "ctrl": begin
      t_ctrl = new(env, name);
      t      = t_ctrl;
    end
    "burst": begin
      t_burst = new(env, name);
      t       = t_burst;
    end
    "replay": begin
      t_replay = new(env, name);
      t        = t_replay;
    end
    "nack": begin
      t_nack = new(env, name);
      t      = t_nack;
    end
    "fail": begin
      t_fail = new(env, name);
      t      = t_fail;
    end
    "inject": begin
      t_inject = new(env, name);
      t        = t_inject;
    end
    "soak": begin
      t_soak = new(env, name);
      t      = t_soak;
    end
    default: begin
      $error("unknown test %s", test);
      $display("TEST FAILED");
      $finish;
    end
  endcase
  $display("%s: start", name);
  env.start();
  t.run();
  errors     = env.total_errors() + t.errors;
  sim_errors = ori_tb_util_pkg::ori_tb_error_count();
  if (errors == 0 && sim_errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("%s: %0d bench errors, %0d errors and failed assertions in the simulation", name,
             errors, sim_errors);
    $display("TEST FAILED");
  end
  $finish;
endtask
