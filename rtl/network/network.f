rtl/network/ori_network.sv
