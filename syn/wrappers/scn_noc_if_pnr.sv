// Network link with its flit streams as flat ports, a layout top.
module scn_noc_if_pnr
  import scn_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     TileW-1:0] tile_id_i,
    input  logic                  init_done_i,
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

    // REQUEST FLITS OUT
    input  logic  request_out_valid_i,
    input  flit_t request_out_flit_i,
    output logic  request_out_ready_o,

    // REPLY FLITS OUT
    input  logic  reply_out_valid_i,
    input  flit_t reply_out_flit_i,
    output logic  reply_out_ready_o,

    // REQUEST FLITS IN
    output logic  request_in_valid_o,
    output flit_t request_in_flit_o,
    input  logic  request_in_ready_i,

    // REPLY FLITS IN
    output logic  reply_in_valid_o,
    output flit_t reply_in_flit_o,
    input  logic  reply_in_ready_i
);

  scn_flit_if request_out ();
  scn_flit_if reply_out ();
  scn_flit_if request_in ();
  scn_flit_if reply_in ();

  assign request_out.valid = request_out_valid_i;
  assign request_out.flit = request_out_flit_i;
  assign request_out_ready_o = request_out.ready;

  assign reply_out.valid = reply_out_valid_i;
  assign reply_out.flit = reply_out_flit_i;
  assign reply_out_ready_o = reply_out.ready;

  assign request_in_valid_o = request_in.valid;
  assign request_in_flit_o = request_in.flit;
  assign request_in.ready = request_in_ready_i;

  assign reply_in_valid_o = reply_in.valid;
  assign reply_in_flit_o = reply_in.flit;
  assign reply_in.ready = reply_in_ready_i;

  scn_noc_if u_noc_if (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tile_id_i(tile_id_i),
      .init_done_i(init_done_i),
      .noc_out_valid(noc_out_valid),
      .noc_out_class(noc_out_class),
      .noc_out_head(noc_out_head),
      .noc_out_tail(noc_out_tail),
      .noc_out_poison(noc_out_poison),
      .noc_out_data(noc_out_data),
      .noc_out_credit(noc_out_credit),
      .noc_in_valid(noc_in_valid),
      .noc_in_class(noc_in_class),
      .noc_in_head(noc_in_head),
      .noc_in_tail(noc_in_tail),
      .noc_in_poison(noc_in_poison),
      .noc_in_data(noc_in_data),
      .noc_in_credit(noc_in_credit),
      .request_out(request_out),
      .reply_out(reply_out),
      .request_in(request_in),
      .reply_in(reply_in)
  );

endmodule
