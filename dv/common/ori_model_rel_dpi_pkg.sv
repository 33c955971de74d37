// ori_model_rel_dpi_pkg: DPI-C imports of the reference model's counter and error-capture part
// (dv/model/ori_model_rel_dpi.cpp; C++ reference model document, "Counters" and "Error
// capture"). Build: list $(ORI_MODEL_DPI_SRCS) of dv/model/model.mk as sources.
package ori_model_rel_dpi_pkg;

  // Packet list and expected counts (one list per simulation).
  import "DPI-C" function int ori_model_cnt_reset(input int cfg);
  // Routers on the path; -1 route error (injected, never ejected); -2 bad arguments.
  import "DPI-C" function int ori_model_cnt_add(
    input int src,
    input int dst,
    input int cls,
    input int flits
  );
  // what 0 flits, 1 packets that leave the output port
  import "DPI-C" function int ori_model_cnt_port(
    input int router,
    input int port,
    input int what
  );
  // dir 0 injected, 1 ejected by the NI flit port, per class
  import "DPI-C" function int ori_model_cnt_ni(
    input int router,
    input int dir,
    input int cls
  );
  import "DPI-C" function int ori_model_cnt_route_errors();
  // which 0 busy min, 1 busy max, 2 stall min, 3 stall max over window counted cycles
  import "DPI-C" function int ori_model_cnt_bound(
    input int router,
    input int port,
    input int window,
    input int lone,
    input int which
  );
  // 0, or 1 flits differ, 2 busy below flits, 3 busy above max, 4 stall above busy,
  // 5 stall above max, -1 bad arguments
  import "DPI-C" function int ori_model_cnt_check(
    input int router,
    input int port,
    input int window,
    input int lone,
    input int busy,
    input int flits,
    input int stall
  );

  // Error capture: expectation of one flit hit by an injection; fields by ori_model_err_field:
  // 0..4 header event {kind, syndrome, vc, src, dst}, 5..9 payload event, 10 discarded,
  // 11 rebuilt, 12 poisoned, 13 exact, 14 / 15 header / payload event captures.
  import "DPI-C" function int ori_model_err_expect(
    input int cfg,
    input int head,
    input int tail,
    input int poison,
    input int vc,
    input int dst,
    input int src,
    input int link_vc,
    input int hdr_mask,
    input int pl0,
    input int pl1,
    input int pl2,
    input int pl3,
    input int in_packet
  );
  import "DPI-C" function int ori_model_err_field(input int field);
  // which 0: router, 1: log port that checks flits injected at (router, port 0..5); -1 absent
  import "DPI-C" function int ori_model_err_site(
    input int cfg,
    input int router,
    input int port,
    input int which
  );
  import "DPI-C" function int ori_model_secded_syndrome(
    input int k,
    input int m0,
    input int m1,
    input int m2,
    input int m3
  );
  // 0 none, 1 corrected, 2 uncorrectable
  import "DPI-C" function int ori_model_secded_decode(
    input int k,
    input int syndrome
  );
  import "DPI-C" function int ori_model_codeword_w(input int k);

  // One cycle of an error-log counter (16 bits, saturating; the node's counter-overflow
  // flag): value and flag before the cycle, inc events (0..2), a counter clear and a flag
  // clear in the cycle. Returns the value after the cycle in [15:0], the flag in [16] and in
  // [17] whether this cycle's events set the flag; -1 for an argument out of range.
  import "DPI-C" function int ori_model_err_cnt_step(
    input int value,
    input int flag,
    input int inc,
    input int clear_cnt,
    input int clear_flag
  );

endpackage
