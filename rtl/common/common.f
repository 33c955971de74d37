rtl/common/ori_parity.sv
rtl/common/ori_byte_parity_gen.sv
rtl/common/ori_byte_parity_chk.sv
rtl/common/ori_secded_enc.sv
rtl/common/ori_secded_dec.sv
rtl/common/ori_rr_arb.sv
rtl/common/ori_fifo.sv
rtl/common/ori_credit_counter.sv
rtl/common/ori_credit_return.sv
rtl/common/ori_onehot_mux.sv
rtl/common/ori_link_tx.sv
rtl/common/ori_link_pre_det.sv
rtl/common/ori_link_sender.sv
rtl/common/ori_link_receiver.sv
rtl/common/ori_sync.sv
rtl/common/ori_rst_sync.sv
