// Memory tile link with its flit interfaces flattened for cocotb.
module home_link_tb
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // LINK
    output logic                   noc_out_valid,
    output logic [ HomeClassW-1:0] noc_out_class,
    output logic                   noc_out_head,
    output logic                   noc_out_tail,
    output logic                   noc_out_poison,
    output logic [      FlitW-1:0] noc_out_data,
    input  logic [HomeClasses-1:0] noc_out_credit,
    input  logic                   noc_in_valid,
    input  logic [ HomeClassW-1:0] noc_in_class,
    input  logic                   noc_in_head,
    input  logic                   noc_in_tail,
    input  logic                   noc_in_poison,
    input  logic [      FlitW-1:0] noc_in_data,
    output logic [HomeClasses-1:0] noc_in_credit,

    // SENDERS
    input  logic             reply_out_valid,
    output logic             reply_out_ready,
    input  logic             reply_out_head,
    input  logic             reply_out_tail,
    input  logic             reply_out_poison,
    input  logic [FlitW-1:0] reply_out_data,
    input  logic             probe_out_valid,
    output logic             probe_out_ready,
    input  logic             probe_out_head,
    input  logic             probe_out_tail,
    input  logic             probe_out_poison,
    input  logic [FlitW-1:0] probe_out_data,

    // RECEIVERS
    output logic             request_in_valid,
    input  logic             request_in_ready,
    output logic             request_in_head,
    output logic             request_in_tail,
    output logic             request_in_poison,
    output logic [FlitW-1:0] request_in_data,
    output logic             reply_in_valid,
    input  logic             reply_in_ready,
    output logic             reply_in_head,
    output logic             reply_in_tail,
    output logic             reply_in_poison,
    output logic [FlitW-1:0] reply_in_data,
    output logic             probe_in_valid,
    input  logic             probe_in_ready,
    output logic             probe_in_head,
    output logic             probe_in_tail,
    output logic             probe_in_poison,
    output logic [FlitW-1:0] probe_in_data,

    output logic             bad_class_o,
    output logic             bad_class_head,
    output logic [FlitW-1:0] bad_class_data
);

  scn_flit_if reply_out ();
  scn_flit_if probe_out ();
  scn_flit_if request_in ();
  scn_flit_if reply_in ();
  scn_flit_if probe_in ();
  flit_t bad_class_flit;

  // The class field is ignored on the way out, so the bench drives it with the wrong value.
  assign reply_out.valid       = reply_out_valid;
  assign reply_out.flit.cls    = ClassRequest;
  assign reply_out.flit.head   = reply_out_head;
  assign reply_out.flit.tail   = reply_out_tail;
  assign reply_out.flit.poison = reply_out_poison;
  assign reply_out.flit.data   = reply_out_data;
  assign reply_out_ready       = reply_out.ready;
  assign probe_out.valid       = probe_out_valid;
  assign probe_out.flit.cls    = ClassReply;
  assign probe_out.flit.head   = probe_out_head;
  assign probe_out.flit.tail   = probe_out_tail;
  assign probe_out.flit.poison = probe_out_poison;
  assign probe_out.flit.data   = probe_out_data;
  assign probe_out_ready       = probe_out.ready;

  assign request_in_valid      = request_in.valid;
  assign request_in_head       = request_in.flit.head;
  assign request_in_tail       = request_in.flit.tail;
  assign request_in_poison     = request_in.flit.poison;
  assign request_in_data       = request_in.flit.data;
  assign request_in.ready      = request_in_ready;
  assign reply_in_valid        = reply_in.valid;
  assign reply_in_head         = reply_in.flit.head;
  assign reply_in_tail         = reply_in.flit.tail;
  assign reply_in_poison       = reply_in.flit.poison;
  assign reply_in_data         = reply_in.flit.data;
  assign reply_in.ready        = reply_in_ready;
  assign probe_in_valid        = probe_in.valid;
  assign probe_in_head         = probe_in.flit.head;
  assign probe_in_tail         = probe_in.flit.tail;
  assign probe_in_poison       = probe_in.flit.poison;
  assign probe_in_data         = probe_in.flit.data;
  assign probe_in.ready        = probe_in_ready;

  assign bad_class_head        = bad_class_flit.head;
  assign bad_class_data        = bad_class_flit.data;

  scn_home_link u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .noc_out_valid   (noc_out_valid),
      .noc_out_class   (noc_out_class),
      .noc_out_head    (noc_out_head),
      .noc_out_tail    (noc_out_tail),
      .noc_out_poison  (noc_out_poison),
      .noc_out_data    (noc_out_data),
      .noc_out_credit  (noc_out_credit),
      .noc_in_valid    (noc_in_valid),
      .noc_in_class    (noc_in_class),
      .noc_in_head     (noc_in_head),
      .noc_in_tail     (noc_in_tail),
      .noc_in_poison   (noc_in_poison),
      .noc_in_data     (noc_in_data),
      .noc_in_credit   (noc_in_credit),
      .reply_out       (reply_out),
      .probe_out       (probe_out),
      .request_in      (request_in),
      .reply_in        (reply_in),
      .probe_in        (probe_in),
      .bad_class_o     (bad_class_o),
      .bad_class_flit_o(bad_class_flit)
  );

endmodule
