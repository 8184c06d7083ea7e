// Bank ops of the miss unit: slices, walk and maintenance engine onto one crossbar port, answers routed back.
module scn_miss_ops
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SLICES
    input  logic                     op_valid_i        [NumBanks],
    input  bank_req_t                op_req_i          [NumBanks],
    output logic                     op_ready_o        [NumBanks],
    output logic                     op_rsp_valid_o    [NumBanks],
    input  logic                     slice_maint_done_i[NumBanks],
    input  logic      [NumBanks-1:0] claim_valid_i,
    input  logic      [NumBanks-1:0] claim_maint_i,
    input  logic      [NumBanks-1:0] claim_walk_i,

    // RECONFIGURATION WALK
    input  logic                  walk_valid_i,
    input  logic      [BankW-1:0] walk_bank_i,
    input  bank_req_t             walk_req_i,
    output logic                  walk_ready_o,
    output logic                  walk_rsp_valid_o,
    output bank_rsp_t             walk_rsp_o,

    // MAINTENANCE ENGINE
    input  logic                  engine_valid_i,
    input  logic      [BankW-1:0] engine_bank_i,
    input  bank_req_t             engine_req_i,
    output logic                  engine_ready_o,
    output logic                  engine_rsp_valid_o,
    output logic                  copy_started_o,
    output logic                  copy_done_o,

    // CROSSBAR PORT
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_bank_o,
    output bank_req_t             bank_req_o,
    input  logic                  bank_rsp_valid_i,
    input  bank_rsp_t             bank_rsp_i,
    output logic                  bank_rsp_ready_o
);

  localparam int unsigned WalkBit = ReqTagW - 1;
  localparam int unsigned MaintBit = ReqTagW - 2;  // maintenance: engine op, or the end of a clean
  localparam int unsigned Requesters = NumBanks + 2;  // slices, the walk, the maintenance engine

  // RESPONSE ROUTING
  // Answers the tag pipes sent here for waiting loads carry BrspMiss and are dropped.
  logic own_rsp;
  logic maint_rsp;

  assign bank_rsp_ready_o = 1'b1;

  assign maint_rsp = bank_rsp_i.rtag[MaintBit] && (bank_rsp_i.rtag[1:0] == 2'b00);
  assign own_rsp = bank_rsp_valid_i && (bank_rsp_i.resp != BrspMiss) && !bank_rsp_i.rtag[WalkBit]
      && !maint_rsp;
  assign engine_rsp_valid_o = bank_rsp_valid_i && (bank_rsp_i.resp != BrspMiss)
      && !bank_rsp_i.rtag[WalkBit] && maint_rsp;
  assign walk_rsp_valid_o = bank_rsp_valid_i && (bank_rsp_i.resp != BrspMiss)
      && bank_rsp_i.rtag[WalkBit];

  always_comb begin
    walk_rsp_o = bank_rsp_i;
    walk_rsp_o.rtag[WalkBit] = 1'b0;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_rsp
    assign op_rsp_valid_o[bank] = own_rsp && (bank_rsp_i.rtag[3+:BankW] == BankW'(bank));
  end

  // MAINTENANCE COPIES
  always_comb begin
    copy_started_o = 1'b0;
    copy_done_o = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      copy_started_o |= claim_valid_i[bank] && claim_maint_i[bank] && !claim_walk_i[bank];
      copy_done_o |= slice_maint_done_i[bank];
    end
  end

  // BANK OP ARBITER
  localparam int unsigned GrantW = $clog2(Requesters);
  localparam logic [GrantW-1:0] GrantWalk = GrantW'(NumBanks);
  localparam logic [GrantW-1:0] GrantEngine = GrantW'(NumBanks + 1);

  logic [Requesters-1:0] op_request;
  logic                  op_grant_valid;
  logic [    GrantW-1:0] op_grant;
  logic                  op_take;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      op_request[bank] = op_valid_i[bank];
    end
    op_request[NumBanks]   = walk_valid_i;
    op_request[NumBanks+1] = engine_valid_i;
  end

  scn_miss_arbiter #(
      .Width(Requesters)
  ) u_op_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(op_request),
      .take_i   (op_take),
      .valid_o  (op_grant_valid),
      .index_o  (op_grant)
  );

  assign op_take = op_grant_valid && bank_ready_i;
  assign bank_valid_o = op_grant_valid;

  always_comb begin
    if (op_grant == GrantWalk) begin
      bank_bank_o = walk_bank_i;
      bank_req_o = walk_req_i;
      bank_req_o.rtag[WalkBit] = 1'b1;
    end else if (op_grant == GrantEngine) begin
      bank_bank_o = engine_bank_i;
      bank_req_o = engine_req_i;
      bank_req_o.rtag = '0;
      bank_req_o.rtag[MaintBit] = 1'b1;
    end else begin
      bank_bank_o = op_grant[BankW-1:0];
      bank_req_o  = op_req_i[op_grant[BankW-1:0]];
    end
  end

  assign walk_ready_o   = op_take && (op_grant == GrantWalk);
  assign engine_ready_o = op_take && (op_grant == GrantEngine);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_op_ready
    assign op_ready_o[bank] = op_take && (op_grant == GrantW'(bank));
  end

endmodule
