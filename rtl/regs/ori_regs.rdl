// ori_regs.rdl: global registers of Oriole-NoC (register specification, "Global registers").
// 32-bit registers at byte addresses, reached over APB4 in clk_noc through ori_cfg.
// Generated from this file by `make regs` (rtl/regs/regs.mk):
//   rtl/regs/ori_regs_pkg.sv, rtl/regs/ori_regs.sv  PeakRDL regblock, APB4 CPU interface
//   sw/ori_regs.h                                   PeakRDL cheader
// Configuration readback fields are hardware-written inputs that ori_cfg ties to constants
// of its Cfg parameter. TIMEOUT_LIMIT and TIMEOUT_PRESCALE feed the timeout timebase in
// ori_cfg. NODE is an external block: ori_cfg turns each access into one status-chain access
// of ori_chain_master and sets the NODE_ERR flags of a failed one. ERR_GROUP reads the
// summary chain's node bits.
// CTRL.err_report_en gates the error interrupt in ori_cfg; SI_TIMEOUT_LIMIT, CNT_CTRL and
// QUIESCE_REQ leave ori_cfg from their field flops; QUIESCE_ACK reads the NIs' acknowledges,
// registered in ori_cfg. CNT_CTRL.clear is a one-cycle pulse.

addrmap ori_regs {
  name = "Oriole-NoC global registers";
  desc = "Identification, configuration readback, control and the node register window.";

  default regwidth = 32;
  default accesswidth = 32;

  reg {
    name = "Identification";
    field {
      sw = r;
      hw = na;
      desc = "ASCII \"ORIN\".";
    } id[31:0] = 32'h4F52494E;
  } ID @ 0x000;

  reg {
    name = "Version";
    field {
      sw = r;
      hw = na;
      desc = "Minor version.";
    } minor[15:0] = 16'd0;
    field {
      sw = r;
      hw = na;
      desc = "Major version.";
    } major[31:16] = 16'd2;
  } VERSION @ 0x004;

  reg {
    name = "Topology readback";
    field {
      sw = r;
      hw = w;
      desc = "Topology: 0 mesh, 1 ring, 2 hybrid.";
    } topo[1:0];
    field {
      sw = r;
      hw = w;
      desc = "Routing: 0 XY, 1 YX, 2 up-down.";
    } routing[3:2];
    field {
      sw = r;
      hw = w;
      desc = "Number of routers.";
    } routers[15:8];
    field {
      sw = r;
      hw = w;
      desc = "Mesh columns.";
    } mesh_x[23:16];
    field {
      sw = r;
      hw = w;
      desc = "Mesh rows.";
    } mesh_y[31:24];
  } CFG_TOPO @ 0x008;

  reg {
    name = "Width readback";
    field {
      sw = r;
      hw = w;
      desc = "Flit payload bits.";
    } flit_data_w[7:0];
    field {
      sw = r;
      hw = w;
      desc = "AXI data bits.";
    } axi_data_w[15:8];
    field {
      sw = r;
      hw = w;
      desc = "VC buffer depth in flits.";
    } vc_depth[23:16];
    field {
      sw = r;
      hw = w;
      desc = "Ring routers.";
    } ring_size[31:24];
  } CFG_WIDTH @ 0x00C;

  reg {
    name = "Endpoint readback";
    field {
      sw = r;
      hw = w;
      desc = "Number of endpoints.";
    } endpoints[7:0];
    field {
      sw = r;
      hw = w;
      desc = "Number of manager interfaces (MIs).";
    } mis[15:8];
    field {
      sw = r;
      hw = w;
      desc = "Number of subordinate interfaces (SIs).";
    } sis[23:16];
    field {
      sw = r;
      hw = w;
      desc = "Link layer with retry on every link (configuration link_retry).";
    } link_retry[24:24];
  } CFG_EP @ 0x010;

  reg {
    name = "Control";
    field {
      sw = rw;
      hw = r;
      desc = "Clock-gate enable of the routers and NIs; 0 keeps every gate on.";
    } clkgate_en[0:0] = 1'b1;
    field {
      sw = rw;
      hw = r;
      desc = "Error report enable; 0: irq_error_o follows IRQ_TEST.error only (the logs still
              count and capture).";
    } err_report_en[1:1] = 1'b1;
  } CTRL @ 0x014;

  reg {
    name = "Transaction timeout limit";
    field {
      sw = rw;
      hw = r;
      desc = "MI transaction timeout in ticks of the timeout timebase; 0 disables the timeout.";
    } limit[15:0] = 16'd1024;
  } TIMEOUT_LIMIT @ 0x018;

  reg {
    name = "Timeout timebase prescaler";
    field {
      sw = rw;
      hw = r;
      desc = "NoC cycles per timeout tick minus one.";
    } prescale[15:0] = 16'd63;
  } TIMEOUT_PRESCALE @ 0x01C;

  reg {
    name = "Node access errors";
    desc = "Sticky flags of node window accesses answered with PSLVERR; write 1 to clear.";
    field {
      sw = rw;
      hw = r;
      onwrite = woclr;
      hwset;
      desc = "A node or its chain stop answered err (unmapped or misaligned offset, absent node,
              write to a read-only register).";
    } node_err[0:0] = 1'b0;
    field {
      sw = rw;
      hw = r;
      onwrite = woclr;
      hwset;
      desc = "No answer within the status-chain time-out.";
    } timeout[1:1] = 1'b0;
    field {
      sw = rw;
      hw = r;
      onwrite = woclr;
      hwset;
      desc = "The request returned unanswered (node index beyond the stops, or the stop still
              open with an earlier access).";
    } unanswered[2:2] = 1'b0;
    field {
      sw = rw;
      hw = r;
      onwrite = woclr;
      hwset;
      desc = "A node write with a byte strobe clear; answered err without a chain access.";
    } strobe[3:3] = 1'b0;
  } NODE_ERR @ 0x020;

  reg {
    name = "First failed node access";
    desc = "Address of the first node window access that failed while NODE_ERR read zero.";
    field {
      sw = r;
      hw = w;
      desc = "Node register byte offset.";
    } offset[11:0];
    field {
      sw = r;
      hw = w;
      desc = "Node: router index.";
    } node[20:16];
    field {
      sw = r;
      hw = w;
      desc = "1 write, 0 read.";
    } write[31:31];
  } NODE_ERR_ADDR @ 0x024;

  reg {
    name = "Interrupt status";
    field {
      sw = r;
      hw = w;
      desc = "Error summary: some node has an error flag of ERR_STATUS set (capture, overflow,
              counter overflow, link).";
    } error[0:0];
    field {
      sw = r;
      hw = w;
      desc = "Timeout summary: some node has ERR_STATUS.timeout set (an MI or SI timeout).";
    } timeout[1:1];
  } IRQ_STATUS @ 0x040;

  reg {
    name = "Interrupt enable";
    field {
      sw = rw;
      hw = r;
      desc = "Error interrupt enable.";
    } error[0:0] = 1'b0;
    field {
      sw = rw;
      hw = r;
      desc = "Timeout interrupt enable.";
    } timeout[1:1] = 1'b0;
  } IRQ_ENABLE @ 0x044;

  reg {
    name = "Interrupt test";
    field {
      sw = rw;
      hw = r;
      desc = "Force the error interrupt.";
    } error[0:0] = 1'b0;
    field {
      sw = rw;
      hw = r;
      desc = "Force the timeout interrupt.";
    } timeout[1:1] = 1'b0;
  } IRQ_TEST @ 0x048;

  reg {
    name = "SI subordinate response timeout limit";
    field {
      sw = rw;
      hw = r;
      desc = "SI subordinate response timeout in ticks of the timeout timebase; 0 disables it.";
    } limit[15:0] = 16'd512;
  } SI_TIMEOUT_LIMIT @ 0x04C;

  reg {
    name = "Performance counter control";
    field {
      sw = rw;
      hw = r;
      desc = "Counters count while set (and freeze is clear).";
    } enable[0:0] = 1'b1;
    field {
      sw = rw;
      hw = r;
      desc = "Hold every counter of the fabric: a consistent snapshot.";
    } freeze[1:1] = 1'b0;
    field {
      sw = w;
      hw = r;
      singlepulse;
      desc = "Write 1: zero every counter of the fabric (one-cycle pulse; reads 0).";
    } clear[2:2] = 1'b0;
  } CNT_CTRL @ 0x050;

  reg {
    name = "Quiesce request";
    field {
      sw = rw;
      hw = r;
      desc = "Quiesce request per endpoint index, ORed with the endpoint's qreq_i pin.";
    } req[31:0] = 32'd0;
  } QUIESCE_REQ @ 0x054;

  reg {
    name = "Quiesce acknowledge";
    field {
      sw = r;
      hw = w;
      desc = "Quiesce acknowledge per endpoint index: drained and fenced.";
    } ack[31:0];
  } QUIESCE_ACK @ 0x058;

  reg {
    name = "Error group status";
    field {
      sw = r;
      hw = w;
      desc = "Bit r: ERR_STATUS of the status node of router r is nonzero (summary chain).";
    } nodes[31:0];
  } ERR_GROUP @ 0x05C;

  external mem {
    name = "Node register window";
    desc = "Byte 0x1000 * r + offset: node register offset of router r; one APB transfer is one
            status-chain access, PREADY low until the chain answers, PSLVERR on err.";
    mementries = 32768;
    memwidth = 32;
    sw = rw;
  } NODE @ 0x20000;
};
