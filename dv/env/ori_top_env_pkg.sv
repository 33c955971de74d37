// ori_top_env_pkg: the class-based top-level verification environment of ori_noc_edge and
// ori_noc_hub (bench tb in tb_top.sv):
//   ori_top_cfg            configuration object: fabric, ports, traffic and backpressure knobs
//   ori_top_apb_port       register access of the C driver (ori_drv_dpi_pkg) by the APB agent
//   ori_top_txn            one manager transaction with its prediction
//   ori_top_refmem         reference memory of one SI's address space
//   ori_top_cov            covergroups and own bin counts (cover points of the test plan)
//   ori_top_err_rec        one record of the interrupt service
//   ori_top_drv            the C driver over DPI, serialized; service, injection, counters
//   ori_top_inj            one error injection with its prediction
//   ori_top_link_pred      the model's link pair: what a link-layer injection adds to the log
//   ori_top_err_sb         error scoreboard: counters, captures, affected transactions
//   ori_top_scoreboard     end-to-end scoreboard (model's address map, reference memories)
//   ori_top_irq_agent      interrupt agent: services irq_error_o and irq_timeout_o
//   ori_top_env            agents, scoreboards, coverage, driver, resets, watchdog
//   ori_top_traffic_vseq   constrained-random traffic virtual sequence
//   ori_top_inj_seq        error-injection sequence
//   tests/ori_top_*_test   one test class per file, chosen by +top_test=<name>
// Also needs ori_model_axi5_dpi_pkg (AXI5 poison and data-check model).
// Needs ori_axi_agent_pkg, ori_apb_agent_pkg, ori_model_axi_dpi_pkg, ori_model_dpi_pkg,
// ori_drv_dpi_pkg, ori_model_rel_dpi_pkg, ori_model_link_dpi_pkg, ori_tb_flit_pkg and the interfaces ori_axi_if,
// ori_apb_if and ori_top_ctl_if compiled first (dv/env/top_env.f). The bench's modules
// publish their interfaces in g_mi_vif, g_si_vif, g_apb_vif and g_ctl_vif.
package ori_top_env_pkg;

  import ori_axi_agent_pkg::*;
  import ori_apb_agent_pkg::*;
  import ori_model_axi_dpi_pkg::*;
  import ori_model_dpi_pkg::*;
  import ori_drv_dpi_pkg::*;
  import ori_model_rel_dpi_pkg::*;
  import ori_model_axi5_dpi_pkg::*;

  localparam int unsigned MaxPorts = 16;  // MIs or SIs of a fabric

  typedef class ori_top_cov;
  typedef class ori_top_cfg;
  typedef class ori_top_env;
  // Coverage collector of the running test, sampled by the probes bound into the design.
  ori_top_cov g_cov;
  // Environment of the running test, once its agents are started (ori_top_env::start): the
  // clock process of every port (ori_top_port) advances that port's agents through it.
  ori_top_env g_env;
  // Interfaces of the bench (ori_top_harness, ori_top_port)
  virtual ori_axi_if g_mi_vif[MaxPorts];
  virtual ori_axi_if g_si_vif[MaxPorts];
  virtual ori_apb_if g_apb_vif;
  virtual ori_top_ctl_if g_ctl_vif;

  `include "ori_top_cfg.svh"
  `include "ori_top_apb_port.svh"
  `include "ori_top_txn.svh"
  `include "ori_top_refmem.svh"
  `include "ori_top_cov.svh"
  `include "ori_top_err_rec.svh"
  `include "ori_top_drv.svh"
  `include "ori_top_inj.svh"
  `include "ori_top_link_pred.svh"
  `include "ori_top_err_sb.svh"
  `include "ori_top_scoreboard.svh"
  `include "ori_top_irq_agent.svh"
  `include "ori_top_env.svh"
  `include "ori_top_traffic_vseq.svh"
  `include "ori_top_inj_seq.svh"
  `include "ori_top_hooks.svh"
  `include "tests/ori_top_base_test.svh"
  `include "tests/ori_top_ref_placement_test.svh"
  `include "tests/ori_top_random_test.svh"
  `include "tests/ori_top_ordering_test.svh"
  `include "tests/ori_top_reset_test.svh"
  `include "tests/ori_top_hub_test.svh"
  `include "tests/ori_top_perf_test.svh"
  `include "tests/ori_top_err_single_test.svh"
  `include "tests/ori_top_err_payload_test.svh"
  `include "tests/ori_top_err_header_test.svh"
  `include "tests/ori_top_err_prelink_test.svh"
  `include "tests/ori_top_route_parity_test.svh"
  `include "tests/ori_top_timeout_test.svh"
  `include "tests/ori_top_w_overtake_test.svh"
  `include "tests/ori_top_saturate_test.svh"
  `include "tests/ori_top_err_soak_test.svh"
  `include "tests/ori_top_counters_test.svh"
  `include "tests/ori_top_quiesce_test.svh"
  `include "tests/ori_top_gating_test.svh"
  `include "tests/ori_top_scan_test.svh"
  `include "tests/ori_top_irq_group_test.svh"
  `include "tests/ori_top_link_stuck_test.svh"
  `include "tests/ori_top_link_regs_test.svh"
  `include "tests/ori_top_axi5_test.svh"

  // One rising edge of the clock of MI (is_mi) or SI port idx, called by that port's clock
  // process (ori_top_port): the port's agent and monitor take the edge (ori_top_env::port_edge)
  // once the environment has started them; before that, nothing.
  function automatic void port_edge(bit is_mi, int unsigned idx);
    if (g_env != null) g_env.port_edge(is_mi, idx);
  endfunction

  // The test named by +top_test; null for an unknown name. Tests that run on several
  // configurations carry the configuration in their name.
  function automatic ori_top_base_test make_test(string name, ori_top_cfg cfg);
    ori_top_ref_placement_test t_ref;
    ori_top_random_test        t_random;
    ori_top_ordering_test      t_ordering;
    ori_top_reset_test         t_reset;
    ori_top_hub_test           t_hub;
    ori_top_perf_test          t_perf;
    ori_top_err_single_test    t_single;
    ori_top_err_payload_test   t_payload;
    ori_top_err_header_test    t_header;
    ori_top_err_prelink_test   t_prelink;
    ori_top_route_parity_test  t_parity;
    ori_top_timeout_test       t_timeout;
    ori_top_w_overtake_test    t_overtake;
    ori_top_saturate_test      t_saturate;
    ori_top_err_soak_test      t_soak;
    ori_top_counters_test      t_counters;
    ori_top_quiesce_test       t_quiesce;
    ori_top_gating_test        t_gating;
    ori_top_scan_test          t_scan;
    ori_top_irq_group_test     t_group;
    ori_top_link_stuck_test    t_stuck;
    ori_top_link_regs_test     t_link_regs;
    ori_top_axi5_test          t_axi5;
    case (name)
      "top_ref_placement": begin
        t_ref = new(cfg);
        return t_ref;
      end
      "top_random_edge", "top_random_edge_yx": begin
        t_random = new(cfg, name);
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
      "top_err_single_edge", "top_err_single_hub": begin
        t_single = new(cfg, name);
        return t_single;
      end
      "top_err_payload_edge", "top_err_payload_hub": begin
        t_payload = new(cfg, name);
        return t_payload;
      end
      "top_err_header_edge", "top_err_header_hub": begin
        t_header = new(cfg, name);
        return t_header;
      end
      "top_err_prelink_edge": begin
        t_prelink = new(cfg, name);
        return t_prelink;
      end
      "top_route_parity_hub": begin
        t_parity = new(cfg);
        return t_parity;
      end
      "top_timeout_edge", "top_timeout_hub": begin
        t_timeout = new(cfg, name);
        return t_timeout;
      end
      "top_w_overtake_edge", "top_w_overtake_hub": begin
        t_overtake = new(cfg, name);
        return t_overtake;
      end
      "top_saturate_hub": begin
        t_saturate = new(cfg, name);
        return t_saturate;
      end
      "top_err_soak_edge", "top_err_soak_hub", "top_link_soak_edge": begin
        t_soak = new(cfg, name);
        return t_soak;
      end
      "top_counters_edge", "top_counters_hub": begin
        t_counters = new(cfg, name);
        return t_counters;
      end
      "top_quiesce_edge", "top_quiesce_hub": begin
        t_quiesce = new(cfg, name);
        return t_quiesce;
      end
      "top_gating_edge", "top_gating_hub": begin
        t_gating = new(cfg, name);
        return t_gating;
      end
      "top_scan_edge", "top_scan_hub": begin
        t_scan = new(cfg, name);
        return t_scan;
      end
      "top_irq_group_hub": begin
        t_group = new(cfg, name);
        return t_group;
      end
      "top_link_stuck_edge": begin
        t_stuck = new(cfg, name);
        return t_stuck;
      end
      "top_link_regs_edge": begin
        t_link_regs = new(cfg, name);
        return t_link_regs;
      end
      "top_axi5_poison_edge", "top_axi5_chk_edge", "top_axi5_off_hub": begin
        t_axi5 = new(cfg, name);
        return t_axi5;
      end
      default: return null;
    endcase
  endfunction

endpackage
