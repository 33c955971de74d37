// ori_drv_dpi_pkg: DPI-C imports of the fabric's C driver (sw/dpi/ori_noc_drv_dpi.c) and the
// task that serves the driver's register transfers from an APB agent that takes time.
// Contract with the testbench (integration guide, "Driver"):
// - Direct: the context tasks below run the driver at once; its register accesses call the
//   tasks the testbench exports, `export "DPI-C" task ori_tb_apb_read` (input int addr,
//   output int data) and `export "DPI-C" task ori_tb_apb_write` (input int addr, input int
//   data), with addr the byte offset in the register block. Verilator refuses timing controls
//   inside exported tasks, so there they must complete in zero time.
// - Stepped: ori_drv_run runs one command and performs each transfer that the driver asks for
//   through an ori_drv_apb_port object, whose tasks may take simulation time.
// Build: list sw/dpi/ori_noc_drv_dpi.c, sw/ori_noc_drv.c and sw/ori_noc_topo.c as sources and
// -CFLAGS -I<repo>/sw; the stepped way runs the driver on a POSIX thread.
package ori_drv_dpi_pkg;

  // Driver result codes (ori_noc_err_e of sw/ori_noc_drv.h), for the testbench's checks: a
  // given bench uses only some of them.
  /* verilator lint_off UNUSEDPARAM */
  localparam int OriNocOk = 0;
  localparam int OriNocEinval = -1;
  localparam int OriNocEid = -2;
  localparam int OriNocEversion = -3;
  localparam int OriNocEconfig = -4;
  localparam int OriNocEbusy = -5;
  localparam int OriNocEtimeout = -6;
  localparam int OriNocEchain = -7;
  localparam int OriNocEoverrun = -8;
  localparam int OriNocEverify = -9;
  localparam int OriNocEparity = -10;
  localparam int OriNocEnotable = -11;
  localparam int OriNocEstate = -12;
  /* verilator lint_on UNUSEDPARAM */

  // Commands of the stepped way (arguments a0..a5, outputs o0..o3).
  typedef enum int {
    OriDrvCmdInit         = 0,  // ori_noc_init
    OriDrvCmdBringup      = 1,  // init, then compute, load and verify the up-down tables
    OriDrvCmdNodeRead     = 2,  // a0 node, a1 offset; o0 value
    OriDrvCmdNodeWrite    = 3,  // a0 node, a1 offset, a2 value
    OriDrvCmdSetRegion    = 4,  // a0 MI router, a1 region, a2 base, a3 limit, a4 dest, a5 enable
    OriDrvCmdGetRegion    = 5,  // a0 MI router, a1 region; o0 base, o1 limit, o2 dest, o3 enable
    OriDrvCmdUpdownVerify = 6,  // read back the tables of the last bring-up
    OriDrvCmdRouteInject  = 7   // a0 router, a1 dst, a2 phase: entry with inverted parity
  } ori_drv_cmd_e;

  // Functions without register access.
  import "DPI-C" function int ori_drv_set_scope(input string scope_name);
  import "DPI-C" function int ori_drv_set_endpoint(
    input int router,
    input int kind
  );
  import "DPI-C" function int ori_drv_table_entry(
    input int router,
    input int dst,
    input int phase
  );
  import "DPI-C" function int ori_drv_fabric(input int field);
  import "DPI-C" function string ori_drv_strerror(input int err);

  // Direct way: context tasks whose register accesses call the exported tasks.
  import "DPI-C" context task ori_drv_init(output int result);
  import "DPI-C" context task ori_drv_run_bringup(output int result);
  import "DPI-C" context task ori_drv_node_read(
    input  int node,
    input  int offset,
    output int value,
    output int result
  );
  import "DPI-C" context task ori_drv_node_write(
    input  int node,
    input  int offset,
    input  int value,
    output int result
  );
  import "DPI-C" context task ori_drv_set_region(
    input  int mi_router,
    input  int region,
    input  int base,
    input  int limit,
    input  int dest,
    input  int enable,
    output int result
  );
  import "DPI-C" context task ori_drv_get_region(
    input  int mi_router,
    input  int region,
    output int base,
    output int limit,
    output int dest,
    output int enable,
    output int result
  );
  import "DPI-C" context task ori_drv_updown_verify(output int result);
  import "DPI-C" context task ori_drv_inject_route_parity(
    input  int router,
    input  int dst,
    input  int phase,
    output int result
  );

  // Stepped way: functions that never call an exported task.
  import "DPI-C" function int ori_drv_step_start(
    input int cmd,
    input int a0,
    input int a1,
    input int a2,
    input int a3,
    input int a4,
    input int a5
  );
  import "DPI-C" function int ori_drv_step_next(
    output int write,
    output int addr,
    output int wdata
  );
  import "DPI-C" function void ori_drv_step_rdata(input int rdata);
  import "DPI-C" function int ori_drv_step_result(
    output int o0,
    output int o1,
    output int o2,
    output int o3
  );

  // Register access of the stepped way; the testbench's APB agent implements it.
  `include "ori_drv_apb_port.svh"

  // Run one driver command, performing its transfers through port. The driver bounds every
  // poll loop, so the number of transfers is bounded. result: a driver result code.
  task automatic ori_drv_run(input ori_drv_apb_port port, input ori_drv_cmd_e cmd,
                             input int args[6], output int outs[4], output int result);
    int is_write;
    int addr;
    int wdata;
    int rdata;
    int more;
    outs = '{default: 0};
    if (ori_drv_step_start(
            int'(cmd), args[0], args[1], args[2], args[3], args[4], args[5]
        ) != 0) begin
      result = OriNocEstate;
      return;
    end
    more = ori_drv_step_next(is_write, addr, wdata);
    while (more == 1) begin
      if (is_write != 0) begin
        port.write(addr, wdata);
      end else begin
        port.read(addr, rdata);
        ori_drv_step_rdata(rdata);
      end
      more = ori_drv_step_next(is_write, addr, wdata);
    end
    result = ori_drv_step_result(outs[0], outs[1], outs[2], outs[3]);
  endtask

endpackage
