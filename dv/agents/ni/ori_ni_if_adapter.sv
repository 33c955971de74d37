// ori_ni_if_adapter: connects an ori_ni_if to the typed class channels of one
// ori_ni_flit_port. ni_flit_t is the configuration's ORI_TYPEDEF_NOC ni_flit_t
// {head, tail, poison, node, payload}; node and payload are taken from (or zero-extended into)
// the low bits of the interface fields. Wires only, no latency.
module ori_ni_if_adapter #(
    parameter int unsigned NodeW     = 4,
    parameter int unsigned DataW     = 64,
    parameter type         ni_flit_t = logic
) (
    // Agent side
           ori_ni_if                           bus,
    // Port side, indexed by ori_pkg::msg_class_e
    output logic     [ori_pkg::NumClasses-1:0] inj_valid_o,
    input  logic     [ori_pkg::NumClasses-1:0] inj_ready_i,
    output ni_flit_t [ori_pkg::NumClasses-1:0] inj_flit_o,
    input  logic     [ori_pkg::NumClasses-1:0] ej_valid_i,
    output logic     [ori_pkg::NumClasses-1:0] ej_ready_o,
    input  ni_flit_t [ori_pkg::NumClasses-1:0] ej_flit_i
);

  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned MaxDataW = 128;  // width of the ori_ni_if payload fields

  assign inj_valid_o   = bus.inj_valid;
  assign bus.inj_ready = inj_ready_i;
  assign bus.ej_valid  = ej_valid_i;
  assign ej_ready_o    = bus.ej_ready;

  for (genvar c = 0; c < NumCls; c++) begin : gen_cls
    assign inj_flit_o[c].head    = bus.inj_head[c];
    assign inj_flit_o[c].tail    = bus.inj_tail[c];
    assign inj_flit_o[c].poison  = bus.inj_poison[c];
    assign inj_flit_o[c].node    = bus.inj_node[c][NodeW-1:0];
    assign inj_flit_o[c].payload = bus.inj_payload[c][DataW-1:0];
    assign bus.ej_head[c]        = ej_flit_i[c].head;
    assign bus.ej_tail[c]        = ej_flit_i[c].tail;
    assign bus.ej_poison[c]      = ej_flit_i[c].poison;
    assign bus.ej_node[c]        = ori_pkg::MaxNodeW'(ej_flit_i[c].node);
    assign bus.ej_payload[c]     = MaxDataW'(ej_flit_i[c].payload);
  end

endmodule
