// Link unit under test with its flit interfaces flattened for cocotb.
module noc_if_tb
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             init_done_i,

    // LINK
    output logic                  noc_out_valid,
    output logic                  noc_out_class,
    output logic                  noc_out_head,
    output logic                  noc_out_tail,
    output logic                  noc_out_poison,
    output logic [     FlitW-1:0] noc_out_data,
    input  logic [NumClasses-1:0] noc_out_credit,
    input  logic                  noc_in_valid,
    input  logic                  noc_in_class,
    input  logic                  noc_in_head,
    input  logic                  noc_in_tail,
    input  logic                  noc_in_poison,
    input  logic [     FlitW-1:0] noc_in_data,
    output logic [NumClasses-1:0] noc_in_credit,

    // TILE OUTPUTS
    input  logic             request_out_valid,
    output logic             request_out_ready,
    input  logic             request_out_head,
    input  logic             request_out_tail,
    input  logic             request_out_poison,
    input  logic [FlitW-1:0] request_out_data,
    input  logic             reply_out_valid,
    output logic             reply_out_ready,
    input  logic             reply_out_head,
    input  logic             reply_out_tail,
    input  logic             reply_out_poison,
    input  logic [FlitW-1:0] reply_out_data,

    // TILE INPUTS
    output logic             request_in_valid,
    input  logic             request_in_ready,
    output logic             request_in_class,
    output logic             request_in_head,
    output logic             request_in_tail,
    output logic             request_in_poison,
    output logic [FlitW-1:0] request_in_data,
    output logic             reply_in_valid,
    input  logic             reply_in_ready,
    output logic             reply_in_class,
    output logic             reply_in_head,
    output logic             reply_in_tail,
    output logic             reply_in_poison,
    output logic [FlitW-1:0] reply_in_data
);

  scn_flit_if request_out ();
  scn_flit_if reply_out ();
  scn_flit_if request_in ();
  scn_flit_if reply_in ();

  // TILE OUTPUTS
  assign request_out.valid       = request_out_valid;
  assign request_out.flit.cls    = ClassRequest;
  assign request_out.flit.head   = request_out_head;
  assign request_out.flit.tail   = request_out_tail;
  assign request_out.flit.poison = request_out_poison;
  assign request_out.flit.data   = request_out_data;
  assign request_out_ready       = request_out.ready;

  assign reply_out.valid         = reply_out_valid;
  assign reply_out.flit.cls      = ClassReply;
  assign reply_out.flit.head     = reply_out_head;
  assign reply_out.flit.tail     = reply_out_tail;
  assign reply_out.flit.poison   = reply_out_poison;
  assign reply_out.flit.data     = reply_out_data;
  assign reply_out_ready         = reply_out.ready;

  // TILE INPUTS
  assign request_in_valid        = request_in.valid;
  assign request_in.ready        = request_in_ready;
  assign request_in_class        = request_in.flit.cls;
  assign request_in_head         = request_in.flit.head;
  assign request_in_tail         = request_in.flit.tail;
  assign request_in_poison       = request_in.flit.poison;
  assign request_in_data         = request_in.flit.data;

  assign reply_in_valid          = reply_in.valid;
  assign reply_in.ready          = reply_in_ready;
  assign reply_in_class          = reply_in.flit.cls;
  assign reply_in_head           = reply_in.flit.head;
  assign reply_in_tail           = reply_in.flit.tail;
  assign reply_in_poison         = reply_in.flit.poison;
  assign reply_in_data           = reply_in.flit.data;

  scn_noc_if u_noc_if (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_id_i     (tile_id_i),
      .init_done_i   (init_done_i),
      .noc_out_valid (noc_out_valid),
      .noc_out_class (noc_out_class),
      .noc_out_head  (noc_out_head),
      .noc_out_tail  (noc_out_tail),
      .noc_out_poison(noc_out_poison),
      .noc_out_data  (noc_out_data),
      .noc_out_credit(noc_out_credit),
      .noc_in_valid  (noc_in_valid),
      .noc_in_class  (noc_in_class),
      .noc_in_head   (noc_in_head),
      .noc_in_tail   (noc_in_tail),
      .noc_in_poison (noc_in_poison),
      .noc_in_data   (noc_in_data),
      .noc_in_credit (noc_in_credit),
      .request_out   (request_out),
      .reply_out     (reply_out),
      .request_in    (request_in),
      .reply_in      (reply_in)
  );

endmodule
