rtl/tech/ori_tech_pkg.sv
rtl/tech/ori_tech_clkgate.sv
rtl/tech/ori_tech_sync.sv
rtl/tech/ori_tech_ram_1p_tiles.sv
rtl/tech/ori_tech_ram_2p_tiles.sv
rtl/tech/ori_tech_ram_1p.sv
rtl/tech/ori_tech_ram_2p.sv
