// ori_si_resp_map: the responses the bench's subordinates give, as a function of the address
// (the same function serves the AXI4 and the AXI4-Lite subordinate, and the checks):
//   address bits [11:8] = 0xE: SLVERR; 0xF: DECERR; 0xD: reads change response inside a burst
//   (SLVERR on every word whose bits [5:4] are 3, DECERR where they are 2); 0xC: the same
//   word pattern for writes; otherwise OKAY. A write burst answers with the worst response of
//   its words (DECERR over SLVERR over OKAY), so that an AXI4 subordinate and an AXI4-Lite SI
//   that combines the responses of single transfers give the same B.
class ori_si_resp_map;

  static function bit [1:0] w_resp(bit [63:0] word_addr);
    if (word_addr[11:8] == 4'hE) return ori_pkg::AxiRespSlverr;
    if (word_addr[11:8] == 4'hF) return ori_pkg::AxiRespDecerr;
    if (word_addr[11:8] == 4'hC) begin
      if (word_addr[5:4] == 2'd3) return ori_pkg::AxiRespSlverr;
      if (word_addr[5:4] == 2'd2) return ori_pkg::AxiRespDecerr;
    end
    return ori_pkg::AxiRespOkay;
  endfunction

  static function bit [1:0] r_resp(bit [63:0] word_addr);
    if (word_addr[11:8] == 4'hE) return ori_pkg::AxiRespSlverr;
    if (word_addr[11:8] == 4'hF) return ori_pkg::AxiRespDecerr;
    if (word_addr[11:8] == 4'hD) begin
      if (word_addr[5:4] == 2'd3) return ori_pkg::AxiRespSlverr;
      if (word_addr[5:4] == 2'd2) return ori_pkg::AxiRespDecerr;
    end
    return ori_pkg::AxiRespOkay;
  endfunction

  // Worst of two write responses, DECERR over SLVERR over OKAY (AXI4-Lite SI rule).
  static function bit [1:0] worst(bit [1:0] a, bit [1:0] b);
    if (a == ori_pkg::AxiRespDecerr || b == ori_pkg::AxiRespDecerr) return ori_pkg::AxiRespDecerr;
    if (a == ori_pkg::AxiRespSlverr || b == ori_pkg::AxiRespSlverr) return ori_pkg::AxiRespSlverr;
    return ori_pkg::AxiRespOkay;
  endfunction

endclass
