// ori_link_code.svh: the SECDED parity-check columns of the flit document ("SECDED code") as a
// constant function, for the link-layer property checkers: column i of the code with k data
// bits (data bit i < k: the i-th value of odd population count >= 3 of r bits, by count, then
// value; check bit k + j: the unit vector of row j). Written from the specification, not taken
// from the RTL encoder. `ORI_FV_COLS(name, k, r, n) declares name_col[n], the first n columns
// (r bits each) of the code with k data bits, as constants of the elaboration (one generate
// block per column).
`ifndef ORI_LINK_CODE_SVH
`define ORI_LINK_CODE_SVH

function automatic int unsigned ori_fv_chk_w(input int unsigned k);
  int unsigned r;
  r = 2;
  while ((1 << (r - 1)) < (k + r)) r++;
  return r;
endfunction

function automatic int unsigned ori_fv_col(input int unsigned k, input int unsigned i);
  int unsigned r;
  int unsigned idx;
  int unsigned col;
  r   = ori_fv_chk_w(k);
  idx = 0;
  col = 0;
  if (i >= k) return 1 << (i - k);
  for (int unsigned w = 3; w <= r; w += 2) begin
    for (int unsigned v = 0; v < (1 << r); v++) begin
      if ($countones(v) == w) begin
        if (idx == i) col = v;
        idx++;
      end
    end
  end
  return col;
endfunction

`define ORI_FV_COLS(name, k, r, n)                         \
  logic [r-1:0] name``_col[n];                               \
  for (genvar i = 0; i < n; i++) begin : g_``name``_col      \
    localparam logic [r-1:0] Col = r'(ori_fv_col(k, i));    \
    assign name``_col[i] = Col;                              \
  end

`endif
