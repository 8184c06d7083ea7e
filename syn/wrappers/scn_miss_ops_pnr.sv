// Bank ops of the miss unit with the per-slice arrays as packed flat ports, a layout top.
module scn_miss_ops_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SLICES
    input  logic      [NumBanks-1:0] op_valid_i,
    input  bank_req_t [NumBanks-1:0] op_req_i,
    output logic      [NumBanks-1:0] op_ready_o,
    output logic      [NumBanks-1:0] op_rsp_valid_o,
    input  logic      [NumBanks-1:0] slice_maint_done_i,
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

  logic      op_valid        [NumBanks];
  bank_req_t op_req          [NumBanks];
  logic      op_ready        [NumBanks];
  logic      op_rsp_valid    [NumBanks];
  logic      slice_maint_done[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_slice
    assign op_valid[b]         = op_valid_i[b];
    assign op_req[b]           = op_req_i[b];
    assign op_ready_o[b]       = op_ready[b];
    assign op_rsp_valid_o[b]   = op_rsp_valid[b];
    assign slice_maint_done[b] = slice_maint_done_i[b];
  end

  scn_miss_ops u_ops (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_valid_i        (op_valid),
      .op_req_i          (op_req),
      .op_ready_o        (op_ready),
      .op_rsp_valid_o    (op_rsp_valid),
      .slice_maint_done_i(slice_maint_done),
      .claim_valid_i     (claim_valid_i),
      .claim_maint_i     (claim_maint_i),
      .claim_walk_i      (claim_walk_i),
      .walk_valid_i      (walk_valid_i),
      .walk_bank_i       (walk_bank_i),
      .walk_req_i        (walk_req_i),
      .walk_ready_o      (walk_ready_o),
      .walk_rsp_valid_o  (walk_rsp_valid_o),
      .walk_rsp_o        (walk_rsp_o),
      .engine_valid_i    (engine_valid_i),
      .engine_bank_i     (engine_bank_i),
      .engine_req_i      (engine_req_i),
      .engine_ready_o    (engine_ready_o),
      .engine_rsp_valid_o(engine_rsp_valid_o),
      .copy_started_o    (copy_started_o),
      .copy_done_o       (copy_done_o),
      .bank_valid_o      (bank_valid_o),
      .bank_ready_i      (bank_ready_i),
      .bank_bank_o       (bank_bank_o),
      .bank_req_o        (bank_req_o),
      .bank_rsp_valid_i  (bank_rsp_valid_i),
      .bank_rsp_i        (bank_rsp_i),
      .bank_rsp_ready_o  (bank_rsp_ready_o)
  );

endmodule
