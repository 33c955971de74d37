// ori_top_env_pkg: the class-based top-level verification environment of ori_noc_edge and
// ori_noc_hub (bench tb in tb_top.sv):
//   ori_top_cfg            configuration object: fabric, ports, traffic and backpressure knobs
//   ori_top_apb_port       register access of the C driver (ori_drv_dpi_pkg) by the APB agent
//   ori_top_txn            one manager transaction with its prediction
//   ori_top_refmem         reference memory of one SI's address space
//   ori_top_cov            covergroups: routes, VC occupancy, burst shapes, error classes
//   ori_top_scoreboard     end-to-end scoreboard (model's address map, reference memories)
//   ori_top_env            agents, scoreboard, coverage, driver over DPI, resets
//   ori_top_traffic_vseq   constrained-random traffic virtual sequence
//   tests/ori_top_*_test   one test class per file, chosen by +top_test=<name>
// Needs ori_axi_agent_pkg, ori_apb_agent_pkg, ori_model_axi_dpi_pkg, ori_model_dpi_pkg,
// ori_drv_dpi_pkg and
// the interfaces ori_axi_if, ori_apb_if and ori_top_ctl_if compiled first (dv/env/top_env.f).
package ori_top_env_pkg;

  import ori_axi_agent_pkg::*;
  import ori_apb_agent_pkg::*;
  import ori_model_axi_dpi_pkg::*;
  import ori_model_dpi_pkg::*;
  import ori_drv_dpi_pkg::*;

  localparam int unsigned MaxPorts = 16;  // MIs or SIs of a fabric

  typedef class ori_top_cov;
  // Coverage collector of the running test, sampled by the bench's link probes.
  ori_top_cov g_cov;

  `include "ori_top_cfg.svh"
  `include "ori_top_apb_port.svh"
  `include "ori_top_txn.svh"
  `include "ori_top_refmem.svh"
  `include "ori_top_cov.svh"
  `include "ori_top_scoreboard.svh"
  `include "ori_top_env.svh"
  `include "ori_top_traffic_vseq.svh"
  `include "tests/ori_top_base_test.svh"
  `include "tests/ori_top_ref_placement_test.svh"
  `include "tests/ori_top_random_test.svh"
  `include "tests/ori_top_ordering_test.svh"
  `include "tests/ori_top_reset_test.svh"
  `include "tests/ori_top_hub_test.svh"
  `include "tests/ori_top_perf_test.svh"

  // The test named by +top_test; null for an unknown name.
  function automatic ori_top_base_test make_test(string name, ori_top_cfg cfg);
    ori_top_ref_placement_test t_ref;
    ori_top_random_test        t_random;
    ori_top_ordering_test      t_ordering;
    ori_top_reset_test         t_reset;
    ori_top_hub_test           t_hub;
    ori_top_perf_test          t_perf;
    case (name)
      "top_ref_placement": begin
        t_ref = new(cfg);
        return t_ref;
      end
      "top_random_edge": begin
        t_random = new(cfg);
        return t_random;
      end
      "top_ordering_edge": begin
        t_ordering = new(cfg);
        return t_ordering;
      end
      "top_reset_edge": begin
        t_reset = new(cfg);
        return t_reset;
      end
      "top_hub": begin
        t_hub = new(cfg);
        return t_hub;
      end
      "top_perf_edge": begin
        t_perf = new(cfg);
        return t_perf;
      end
      default: return null;
    endcase
  endfunction

endpackage
