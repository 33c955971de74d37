// ori_lr_tx_credits.svh: the bench's view of an ori_link_sender's credit counter of VC v
// (link document, "Sender": "per VC ... the credit counter"), for the credit-conservation
// checks of the link benches. The counter is internal state of the sender; this macro is the
// one place that names it.
`ifndef ORI_LR_TX_CREDITS_SVH
`define ORI_LR_TX_CREDITS_SVH
`define ORI_LR_TX_CREDITS(inst, v) inst.count_q[v]
`endif
