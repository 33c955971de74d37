// ori_lr_run_test: picks the link-pair test by name (+test=), runs it and prints the verdict:
// TEST PASSED only with no bench error, no mismatch against the model, no scoreboard or sink
// error and no failed assertion or $error in the simulation.

// One case of the test selection: the test class cls on the environment.
`define ORI_LR_TEST(cls) \
  begin                  \
    cls x;               \
    x = new(env, name);  \
    t = x;               \
  end

task automatic ori_lr_run_test(ori_lr_env env, string test);
  ori_lr_test t;
  string      name;
  name = $sformatf("link_%s_cfg%0d_l%0d", test, env.cfg_idx, env.lookahead);
  case (test)
    "single":  `ORI_LR_TEST(ori_lr_single_test)
    "double":  `ORI_LR_TEST(ori_lr_double_test)
    "ctrl":    `ORI_LR_TEST(ori_lr_ctrl_test)
    "burst":   `ORI_LR_TEST(ori_lr_burst_test)
    "replay":  `ORI_LR_TEST(ori_lr_replay_test)
    "nack":    `ORI_LR_TEST(ori_lr_nack_test)
    "fail":    `ORI_LR_TEST(ori_lr_fail_test)
    "inject":  `ORI_LR_TEST(ori_lr_inject_test)
    "soak":    `ORI_LR_TEST(ori_lr_soak_test)
    "prelink": `ORI_LR_TEST(ori_lr_prelink_test)
    default: begin
      $error("unknown test %s", test);
      $display("TEST FAILED");
      $finish;
    end
  endcase
  $display("%s: start", name);
  env.start();
  t.run();
  ori_tb_util_pkg::ori_tb_finish(env.total_errors() + t.errors);
endtask
`undef ORI_LR_TEST
