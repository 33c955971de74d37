// ori_net_gate_if: clock-gating control and observation of the network bench. The test drives
// clkgate_en (ORed in the bench with +NET_CLKGATE into every router's clkgate_en_i); the bench
// copies every router's gated_o into gated and counts the rising edges of every router's gated
// clock (a probe on its clock gate's output) into gclk_edges. Each cycle the interface checks
// that the edge that ends a cycle is missing exactly when gated_o was set in that cycle, and
// counts the gated cycles per router and the mismatches (probe_errors). It also counts every
// router's performance events per output port (perf, from ori_network's perf_o) and every NI
// flit port's injected and ejected flits per class (ni_perf), for comparison with the model.
interface ori_net_gate_if (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned MaxR = ori_pkg::MaxRouters;

  // Driven by the test classes
  logic                                                  clkgate_en;
  // Driven by the bench module
  logic                [MaxR-1:0]                        gated;
  longint unsigned                                       gclk_edges   [MaxR];
  ori_pkg::port_perf_t [MaxR-1:0][ori_pkg::NumPorts-1:0] perf;
  ori_pkg::ni_perf_t   [MaxR-1:0]                        ni_perf;
  longint unsigned                                       ev_busy      [MaxR] [  ori_pkg::NumPorts];
  longint unsigned                                       ev_flit      [MaxR] [  ori_pkg::NumPorts];
  longint unsigned                                       ev_stall     [MaxR] [  ori_pkg::NumPorts];
  longint unsigned                                       ev_inj       [MaxR] [ori_pkg::NumClasses];
  longint unsigned                                       ev_ej        [MaxR] [ori_pkg::NumClasses];
  // Kept here
  longint unsigned                                       gated_cycles [MaxR];
  int unsigned                                           probe_errors;

  longint unsigned                                       edges_prev   [MaxR];
  logic                [MaxR-1:0]                        gated_prev;
  bit                                                    armed;

  initial begin
    clkgate_en   = 1'b0;
    probe_errors = 0;
    armed        = 1'b0;
    for (int unsigned r = 0; r < MaxR; r++) begin
      gclk_edges[r]   = 0;
      gated_cycles[r] = 0;
      for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
        ev_busy[r][p]  = 0;
        ev_flit[r][p]  = 0;
        ev_stall[r][p] = 0;
      end
      for (int unsigned c = 0; c < ori_pkg::NumClasses; c++) begin
        ev_inj[r][c] = 0;
        ev_ej[r][c]  = 0;
      end
    end
  end

  // Event counts, one per set bit and cycle (indexed by router; NI counts by endpoint).
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      for (int unsigned r = 0; r < MaxR; r++) begin
        for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
          if (perf[r][p].busy === 1'b1) ev_busy[r][p]++;
          if (perf[r][p].flit === 1'b1) ev_flit[r][p]++;
          if (perf[r][p].stall === 1'b1) ev_stall[r][p]++;
        end
        for (int unsigned c = 0; c < ori_pkg::NumClasses; c++) begin
          if (ni_perf[r].inj[c] === 1'b1) ev_inj[r][c]++;
          if (ni_perf[r].ej[c] === 1'b1) ev_ej[r][c]++;
        end
      end
    end
  end

  // At the falling edge the edge count includes the rising edge that began this cycle, which
  // ended the previous one; gated_o is sampled for the edge that ends this cycle.
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1) begin
      for (int unsigned r = 0; r < MaxR; r++) begin
        if (armed && ((gclk_edges[r] == edges_prev[r]) != (gated_prev[r] === 1'b1))) begin
          probe_errors++;
          if (probe_errors <= 8) begin
            $error("router %0d: gated_o %b but its gated clock %0s", r, gated_prev[r],
                   (gclk_edges[r] == edges_prev[r]) ? "had no edge" : "had its edge");
          end
        end
        if (gated[r] === 1'b1) gated_cycles[r]++;
        edges_prev[r] = gclk_edges[r];
      end
      gated_prev = gated;
      armed      = 1'b1;
    end else begin
      armed = 1'b0;
    end
  end

  function automatic bit all_gated(int unsigned num_routers);
    for (int unsigned r = 0; r < num_routers; r++) if (gated[r] !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

endinterface
