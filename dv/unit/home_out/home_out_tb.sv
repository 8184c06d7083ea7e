// Reply output under test with its interfaces flattened for cocotb.
module home_out_tb
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,

    // REPLIES
    input  logic                              entry_valid,
    output logic                              entry_ready,
    input  logic [$bits(reply_request_t)-1:0] entry_request,
    output logic                              entry_sent,
    output logic [                       4:0] entry_sent_tag,
    input  logic                              slot_valid,
    output logic                              slot_ready,
    input  logic [$bits(reply_request_t)-1:0] slot_request,
    output logic                              slot_sent,
    output logic [                       4:0] slot_sent_tag,

    // ROW READS
    output logic                 read_valid,
    input  logic                 read_ready,
    output logic [          1:0] read_pool,
    output logic [RowIndexW-1:0] read_index,
    input  logic                 read_rvalid,
    input  logic [     RowW-1:0] read_rdata,

    // FLITS
    output logic             flit_valid,
    input  logic             flit_ready,
    output logic             flit_head,
    output logic             flit_tail,
    output logic             flit_poison,
    output logic [FlitW-1:0] flit_data
);

  scn_home_reply_if entry_reply ();
  scn_home_reply_if slot_reply ();
  scn_home_row_read_if row_read ();
  scn_flit_if flit_out ();

  assign entry_reply.valid   = entry_valid;
  assign entry_reply.request = reply_request_t'(entry_request);
  assign entry_ready         = entry_reply.ready;
  assign entry_sent          = entry_reply.sent;
  assign entry_sent_tag      = entry_reply.sent_tag;

  assign slot_reply.valid    = slot_valid;
  assign slot_reply.request  = reply_request_t'(slot_request);
  assign slot_ready          = slot_reply.ready;
  assign slot_sent           = slot_reply.sent;
  assign slot_sent_tag       = slot_reply.sent_tag;

  assign read_valid          = row_read.valid;
  assign row_read.ready      = read_ready;
  assign read_pool           = row_read.addr.pool;
  assign read_index          = row_read.addr.index;
  assign row_read.rvalid     = read_rvalid;
  assign row_read.rdata      = read_rdata;
  assign row_read.rmask      = '1;

  assign flit_valid          = flit_out.valid;
  assign flit_out.ready      = flit_ready;
  assign flit_head           = flit_out.flit.head;
  assign flit_tail           = flit_out.flit.tail;
  assign flit_poison         = flit_out.flit.poison;
  assign flit_data           = flit_out.flit.data;

  scn_home_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_id_i    (tile_id_i),
      .incarnation_i(incarnation_i),
      .entry_reply  (entry_reply),
      .slot_reply   (slot_reply),
      .row_read     (row_read),
      .flit_out     (flit_out)
  );

endmodule
