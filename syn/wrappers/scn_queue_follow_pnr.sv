// Queue follow-on buffer of the event unit with the per-bank records as packed flat ports, a layout top.
module scn_queue_follow_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TAG PIPES
    input  logic          [NumBanks-1:0]               claim_i,
    output logic          [NumBanks-1:0]               grant_o,
    input  logic          [NumBanks-1:0]               push_i,
    input  queue_follow_t [NumBanks-1:0]               record_i,
    input  logic          [NumBanks-1:0]               release_i,
    input  logic          [NumBanks-1:0][    WayW-1:0] query_way_i,
    input  logic          [NumBanks-1:0][BankSetW-1:0] query_set_i,
    output logic          [NumBanks-1:0]               pending_o,

    // NETWORK INPUT
    input  logic                      reserve_i,
    input  logic          [BankW-1:0] reserve_bank_i,
    output logic                      reserve_ready_o,
    output logic                      valid_o,
    output queue_follow_t             record_o,
    input  logic                      ready_i,
    input  logic                      engine_busy_i,
    input  logic          [ WayW-1:0] engine_way_i,
    input  logic          [ SetW-1:0] engine_set_i
);

  queue_follow_t                record   [NumBanks];
  logic          [    WayW-1:0] query_way[NumBanks];
  logic          [BankSetW-1:0] query_set[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign record[b]    = record_i[b];
    assign query_way[b] = query_way_i[b];
    assign query_set[b] = query_set_i[b];
  end

  scn_queue_follow u_follow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_i        (claim_i),
      .grant_o        (grant_o),
      .push_i         (push_i),
      .record_i       (record),
      .release_i      (release_i),
      .query_way_i    (query_way),
      .query_set_i    (query_set),
      .pending_o      (pending_o),
      .reserve_i      (reserve_i),
      .reserve_bank_i (reserve_bank_i),
      .reserve_ready_o(reserve_ready_o),
      .valid_o        (valid_o),
      .record_o       (record_o),
      .ready_i        (ready_i),
      .engine_busy_i  (engine_busy_i),
      .engine_way_i   (engine_way_i),
      .engine_set_i   (engine_set_i)
  );

endmodule
