// ori_drv_apb_port: register access of the C driver's stepped DPI way (ori_drv_dpi_pkg,
// included there). The testbench's APB agent extends it: read and write perform one APB4
// transfer at a byte offset of the register block and may take simulation time.
// Lint: the arguments of a prototype without body count as unused and undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
virtual class ori_drv_apb_port;
  pure virtual task read(input int addr, output int data);
  pure virtual task write(input int addr, input int data);
endclass
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
