// Data bank with its interfaces flattened for the testbench.
module data_bank_tb
  import scn_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [       TileW-1:0] tile_id_i,
    input  logic                    op_valid,
    input  logic [             2:0] op_op,
    input  logic [             1:0] op_requester,
    input  logic [     ReqTagW-1:0] op_rtag,
    input  logic [             1:0] op_resp,
    input  logic [   HalfAddrW-1:0] op_half_addr,
    input  logic                    op_row,
    input  logic [    RowBytes-1:0] op_strb,
    input  logic [        RowW-1:0] op_data,
    input  logic [CounterSlotW-1:0] op_slot,
    input  logic [     DomainW-1:0] op_owner,
    input  logic [     DomainW-1:0] op_domain,
    input  logic [ TagPayloadW-1:0] op_meta,
    input  logic                    op_scrub,
    output logic                    rsp_valid,
    output logic [             1:0] rsp_requester,
    output logic [     ReqTagW-1:0] rsp_rtag,
    output logic [             1:0] rsp_resp,
    output logic [        RowW-1:0] rsp_data,
    output logic [ WordsPerRow-1:0] rsp_poison,
    input  logic                    rsp_pop,
    output logic                    add_d1,
    output logic [CounterSlotW-1:0] add_d1_slot,
    output logic                    add_d2,
    output logic [CounterSlotW-1:0] add_d2_slot,
    output logic                    fire,
    output logic [CounterSlotW-1:0] fire_slot,
    output logic                    command_valid,
    output logic                    command_poison,
    output logic [     DomainW-1:0] command_owner,
    output logic [       WordW-1:0] command_size,
    output logic [       WordW-1:0] command_source,
    output logic [       WordW-1:0] command_dest,
    output logic [       WordW-1:0] command_ack,
    output logic                    err_valid,
    output logic [             3:0] err_cls,
    output logic [      PaddrW-1:0] err_addr,
    output logic [  ErrSourceW-1:0] err_source,
    output logic                    scrub_corrected,
    output logic                    scrub_uncorrectable,
    output logic                    ready,
    output logic                    spm
);

`ifdef TB_SPM
  localparam bit Spm = 1'b1;
`else
  localparam bit Spm = 1'b0;
`endif

  assign spm = Spm;

  // Simulation starts from random inputs, so the checkers stay off until the first clock edge has passed.
  logic started = 1'b0;
  logic rst_n;

  // verilator lint_off PROCASSINIT
  // The flag needs a known value before the first edge, which only a testbench may give it.
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  assign rst_n = rst_ni && started;

  scn_data_pipe_if pipe ();
  scn_bank_event_if events ();
  scn_err_if err ();
  scn_scrub_if scrub ();
  scn_bank_port_if port ();
  bank_rsp_t rsp;

  assign rsp_valid = port.rsp_valid;
  assign rsp = port.rsp;
  assign port.rsp_pop = rsp_pop;

  assign pipe.valid = op_valid;
  assign pipe.op.op = data_op_e'(op_op);
  assign pipe.op.requester = requester_e'(op_requester);
  assign pipe.op.rtag = op_rtag;
  assign pipe.op.resp = bank_resp_e'(op_resp);
  assign pipe.op.half_addr = op_half_addr;
  assign pipe.op.row = op_row;
  assign pipe.op.strb = op_strb;
  assign pipe.op.data = op_data;
  assign pipe.op.slot = op_slot;
  assign pipe.op.owner = op_owner;
  assign pipe.op.domain = op_domain;
  assign pipe.op.tile = tile_id_i;
  assign pipe.meta = tag_payload_t'(op_meta);
  assign pipe.scrub = op_scrub;

  scn_data_bank #(
      .Spm (Spm),
      .Bank(5)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .tile_id_i(tile_id_i),
      .pipe     (pipe),
      .port     (port),
      .events   (events),
      .err      (err),
      .scrub    (scrub),
      .ready_o  (ready)
  );

  assign rsp_requester = rsp.requester;
  assign rsp_rtag = rsp.rtag;
  assign rsp_resp = rsp.resp;
  assign rsp_data = rsp.data;
  assign rsp_poison = rsp.poison;
  assign add_d1 = events.add_d1;
  assign add_d1_slot = events.add_d1_slot;
  assign add_d2 = events.add_d2;
  assign add_d2_slot = events.add_d2_slot;
  assign fire = events.fire;
  assign fire_slot = events.fire_slot;
  assign command_valid = events.command_valid;
  assign command_poison = events.command_poison;
  assign command_owner = events.command.owner;
  assign command_size = events.command.size;
  assign command_source = events.command.source;
  assign command_dest = events.command.dest;
  assign command_ack = events.command.ack;
  assign err_valid = err.valid;
  assign err_cls = err.report.cls;
  assign err_addr = err.report.addr;
  assign err_source = err.report.source;
  assign scrub_corrected = scrub.data_corrected;
  assign scrub_uncorrectable = scrub.data_uncorrectable;

endmodule
