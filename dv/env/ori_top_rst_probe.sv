// ori_top_rst_probe: bound into every ori_rst_sync of the fabric by the top-level bench. Each
// time a test increments ori_top_hook_probe_pkg::check_req, it compares the synchronized reset
// with the pin reset (in scan mode they must be equal at once, with no clock edge between) and
// counts the outcome. Drives nothing.
module ori_top_rst_probe (
    input logic rst_ni,
    input logic scan_mode_i,
    input logic rst_no
);

  initial ori_top_hook_probe_pkg::rst_syncs++;

  always @(ori_top_hook_probe_pkg::check_req) begin
    ori_top_hook_probe_pkg::rst_checked++;
    if (rst_ni === 1'b0) ori_top_hook_probe_pkg::rst_pin_low++;
    if (rst_no !== rst_ni) begin
      ori_top_hook_probe_pkg::rst_mismatch++;
      $display("%0t reset probe %m: pin %b, synchronized %b, scan_mode_i %b", $time, rst_ni,
               rst_no, scan_mode_i);
    end
  end

endmodule
