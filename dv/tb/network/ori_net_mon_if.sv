// ori_net_mon_if: observation of the endpoint links of the network bench. The bench module
// copies the one-hot valid bits of every endpoint link into it and the number of credits
// returned per VC in each cycle (zero for absent endpoints; without the link layer the credit
// bit, with it the increase of the cumulative count of the backward word), and counts error
// events into err_count; the interface keeps, per endpoint and VC, the balance of flits sent
// minus credits returned on each direction, and the number of cycles since a flit last moved
// on any endpoint link. Balances and counters restart while rst_ni is low. After a drain every
// balance must be zero: every credit is home.
// rst_req is driven by the test classes: high asks the bench for a reset; inj_en (default 1)
// lets the bench's link error injection (+NET_INJ_PER) arm new injections.
interface ori_net_mon_if (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned MaxEp = ori_pkg::MaxRouters;
  // Physical VCs: up to two per class (the torus); unused VCs stay zero.
  localparam int unsigned NumVc = ori_pkg::NumClasses * ori_pkg::MaxVcPerClass;
  // Credits returned per VC and cycle: at most two with the link layer (link document,
  // "Receiver": a flit that left the buffer and an accepted flit discarded).
  localparam int unsigned CreditCntW = 3;

  // Driven by the bench module
  logic [MaxEp-1:0][NumVc-1:0] inj_valid;  // NI to router Local input, one-hot valid
  logic [MaxEp-1:0][NumVc-1:0][CreditCntW-1:0] inj_credit;  // router Local input to NI, credits
  logic [MaxEp-1:0][NumVc-1:0] ej_valid;  // router Local output to NI, one-hot valid
  logic [MaxEp-1:0][NumVc-1:0][CreditCntW-1:0] ej_credit;  // NI to router Local output, credits
  int unsigned err_count;  // error events seen since time zero

  // Driven by the test classes
  logic rst_req;
  logic inj_en;

  // Kept here
  int inj_balance[MaxEp][NumVc];
  int ej_balance[MaxEp][NumVc];
  int unsigned idle_cycles;
  int unsigned cycle;

  initial begin
    cycle       = 0;
    idle_cycles = 0;
    rst_req     = 1'b0;
    inj_en      = 1'b1;
    for (int unsigned e = 0; e < MaxEp; e++) begin
      for (int unsigned v = 0; v < NumVc; v++) begin
        inj_balance[e][v] = 0;
        ej_balance[e][v]  = 0;
      end
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      idle_cycles <= 0;
      for (int unsigned e = 0; e < MaxEp; e++) begin
        for (int unsigned v = 0; v < NumVc; v++) begin
          inj_balance[e][v] <= 0;
          ej_balance[e][v]  <= 0;
        end
      end
    end else begin
      idle_cycles <= ((|inj_valid) || (|ej_valid)) ? 0 : idle_cycles + 1;
      for (int unsigned e = 0; e < MaxEp; e++) begin
        for (int unsigned v = 0; v < NumVc; v++) begin
          inj_balance[e][v] <= inj_balance[e][v] + int'(inj_valid[e][v]) - int'(inj_credit[e][v]);
          ej_balance[e][v]  <= ej_balance[e][v] + int'(ej_valid[e][v]) - int'(ej_credit[e][v]);
        end
      end
    end
  end

  function automatic bit balanced();
    for (int unsigned e = 0; e < MaxEp; e++) begin
      for (int unsigned v = 0; v < NumVc; v++) begin
        if (inj_balance[e][v] != 0 || ej_balance[e][v] != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endinterface
