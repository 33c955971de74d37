// ori_ni_tb_pkg: classes of the NI flit port and ori_link_rx benches (one class per file),
// over the link agent (ori_link_agent_pkg), the NI agent (ori_ni_agent_pkg) and the
// testbench flit helpers (ori_tb_flit_pkg). Compile after those packages and ori_ni_tb_if.
package ori_ni_tb_pkg;

  // Error applied to a flit of the ejection link (the tag of its ori_link_item).
  typedef enum int {
    ErrKindNone,
    ErrKindHdr1,      // one header codeword bit flipped: corrected
    ErrKindHdr2,      // two header codeword bits flipped: uncorrectable
    ErrKindPl1,       // one payload codeword bit flipped: corrected
    ErrKindPl2,       // two payload codeword bits flipped: uncorrectable
    ErrKindVcMis,     // good header whose vc differs from the link's valid
    ErrKindWrongDst,  // good head (and its packet) with dst not the port's node
    ErrKindNoHead     // good flit of a packet whose head was never sent
  } ori_ni_err_kind_e;

  // Arrival of one flit, as the reference model decides it.
  typedef struct {
    bit                         acc;         // accepted into the VC buffer
    bit                         disc;        // discarded (its credit is returned)
    bit                         clean;       // accepted with zero syndrome, not rebuilt
    bit                         rebuilt;     // accepted as the rebuilt poisoned tail
    bit                         from_drain;  // a good head that ended a drain
    ori_tb_flit_pkg::flit_vec_t flit;        // accepted codeword
    ori_pkg::err_evt_t          evt;         // header-side event
  } ori_ni_arr_res_t;

  // Flit offered to the unpacker for an accepted flit, and its payload-side event.
  typedef struct {
    bit                       head;
    bit                       tail;
    bit                       poison;
    int unsigned              node;
    ori_tb_flit_pkg::cw_vec_t payload;
    ori_pkg::err_evt_t        evt;
  } ori_ni_ej_exp_t;

  `include "ori_ni_arrival_model.svh"
  `include "ori_ni_pkt_gen.svh"
  `include "ori_ni_inject_test.svh"
  `include "ori_ni_eject_test.svh"
  `include "ori_ni_link_rx_test.svh"

endpackage
