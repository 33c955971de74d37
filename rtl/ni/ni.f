rtl/ni/ori_link_rx.sv
rtl/ni/ori_ni_inject.sv
rtl/ni/ori_ni_eject.sv
rtl/ni/ori_ni_flit_port.sv
