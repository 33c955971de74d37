// ori_model_axi_dpi_pkg: DPI-C imports of the AXI network interface model (dv/model,
// ori_model_axi.cpp and ori_model_axi_dpi.cpp). Tests take the expected destination or local
// response of every request and the packet sizes from here, never from the design.
// Configuration index: 0 edge XY, 1 edge YX, 2 sensor hub (3, the test ring, has no AXI).
// Each index has one programmable address map, at its reset values until changed. Every
// function returns -1 for an argument out of range.
package ori_model_axi_dpi_pkg;

  // Outcomes of ori_model_axi_expect besides a destination node (>= 0).
  localparam int ExpectSlverr = -2;  // illegal burst, answered SLVERR by the MI
  localparam int ExpectDecerr = -3;  // address decode miss, answered DECERR by the MI

  // Restores the reset address map of the configuration.
  import "DPI-C" function int ori_model_axi_reset_map(input int cfg);
  // Reprograms region idx (0..15), as the driver does through the node registers: base and
  // limit are byte addresses, of which the pages (bits 12 and up) are stored.
  import "DPI-C" function int ori_model_axi_set_region(
    input int     cfg,
    input int     idx,
    input longint base,
    input longint limit,
    input int     dest,
    input int     enable
  );
  // One field of region idx: 0 first byte, 1 last byte (inclusive), 2 dest, 3 enable, 4 base
  // page, 5 limit page (inclusive; the node register values).
  import "DPI-C" function longint ori_model_axi_region(
    input int cfg,
    input int idx,
    input int field
  );
  // Index of the lowest enabled region holding addr; -2 on a miss.
  import "DPI-C" function int ori_model_axi_match(
    input int     cfg,
    input longint addr
  );
  // 1 when the burst is legal under the specification's rules (always for lite = 1).
  import "DPI-C" function int ori_model_axi_burst_legal(
    input int     cfg,
    input longint addr,
    input int     len,
    input int     size,
    input int     burst,
    input int     lite
  );
  // Destination node, ExpectSlverr (checked first) or ExpectDecerr.
  import "DPI-C" function int ori_model_axi_expect(
    input int     cfg,
    input longint addr,
    input int     len,
    input int     size,
    input int     burst,
    input int     lite
  );
  // Packet sizes in flits: request (AW and AR alike, with slot and epoch), W packet of beats
  // (1..16) with or without strobe flits, R packet of beats.
  import "DPI-C" function int ori_model_axi_req_flits(
    input int cfg,
    input int is_aw
  );
  import "DPI-C" function int ori_model_axi_w_flits(
    input int cfg,
    input int beats,
    input int partial
  );
  import "DPI-C" function int ori_model_axi_r_flits(
    input int cfg,
    input int beats
  );

  // MI response matching by slot and epoch (MiTracker of the model): one tracker per MI under
  // test. ori_model_axi_mi_issue registers a request packet (0, MiBadSlot when the slot is
  // busy, MiBadEpoch when the epoch is not the slot's); ori_model_axi_mi_response a B (beats
  // 0) or R packet: MiDrop (late or stale: dropped), else the number of older slots of the tag
  // it proves lost (ori_model_axi_mi_lost(h, k), oldest first), the R packet placed by its
  // first field (burst beat index of its first beat; 0 for a B); ori_model_axi_mi_timeout the
  // timeout's answer of {slot, epoch} (also after the model took a response that the MI
  // dropped in the cycle of the timeout). ori_model_axi_mi_slot field: 0 busy, 1 outcome
  // (MiOpen, MiDone, MiLost, MiTimedOut), 2 SLVERR fill beats of the last completion, 3 R beats
  // delivered, 4 epoch, 5 epoch the next request on the slot must carry (-1 unknown), 6 SLVERR
  // beats placed before the last R packet taken (up to its first: earlier packets of the burst
  // were lost), 7 the last R packet taken was drained (first below the beats delivered or past
  // len: its beats are not delivered, a discard event).
  localparam int MiDrop = -4;
  localparam int MiBadSlot = -5;
  localparam int MiBadEpoch = -6;
  localparam int MiOpen = 0;
  localparam int MiDone = 1;
  localparam int MiLost = 2;
  localparam int MiTimedOut = 3;
  import "DPI-C" function int ori_model_axi_mi_new();
  import "DPI-C" function int ori_model_axi_mi_reset(input int h);
  import "DPI-C" function int ori_model_axi_mi_issue(
    input int h,
    input int is_read,
    input int tag,
    input int slot,
    input int epoch,
    input int beats
  );
  import "DPI-C" function int ori_model_axi_mi_response(
    input int h,
    input int is_read,
    input int tag,
    input int slot,
    input int epoch,
    input int beats,
    input int last,
    input int first
  );
  import "DPI-C" function int ori_model_axi_mi_timeout(
    input int h,
    input int slot,
    input int epoch
  );
  import "DPI-C" function int ori_model_axi_mi_lost(
    input int h,
    input int k
  );
  import "DPI-C" function int ori_model_axi_mi_slot(
    input int h,
    input int slot,
    input int field
  );

endpackage
