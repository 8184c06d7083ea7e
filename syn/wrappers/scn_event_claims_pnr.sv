// Slot claims and commands of the event unit with the per-bank arrays as packed flat ports, a layout top.
module scn_event_claims_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COUNTER SLOT CLAIMS
    input  logic [NumBanks-1:0]             claim_i,
    input  logic [NumBanks-1:0][PaddrW-1:0] claim_line_i,
    input  logic                            none_free_i,
    output logic [NumBanks-1:0]             claim_grant_o,
    output logic                            claim_any_o,
    output logic [  PaddrW-1:0]             granted_line_o,

    // BUSY SLOTS
    input  logic [NumBanks-1:0][CounterSlotW-1:0] busy_slot_i,
    input  logic [NumBanks-1:0]                   table_busy_i,
    input  logic [NumBanks-1:0]                   add_d1_i,
    input  logic [NumBanks-1:0][CounterSlotW-1:0] add_d1_slot_i,
    input  logic [NumBanks-1:0]                   add_d2_i,
    input  logic [NumBanks-1:0][CounterSlotW-1:0] add_d2_slot_i,
    input  logic [NumBanks-1:0]                   fire_i,
    input  logic [NumBanks-1:0][CounterSlotW-1:0] fire_slot_i,
    output logic [NumBanks-1:0]                   busy_o,

    // TRANSFER SLOTS
    input  logic [NumBanks-1:0] xfer_request_i,
    input  logic                xfer_available_i,
    input  logic                xfer_released_i,
    output logic [NumBanks-1:0] xfer_grant_o,

    // COMMANDS
    input  logic     [NumBanks-1:0] command_valid_i,
    input  logic     [NumBanks-1:0] command_poison_i,
    input  command_t [NumBanks-1:0] command_i,
    output logic                    command_valid_o,
    output command_t                command_o
);

  logic     [      PaddrW-1:0] claim_line [NumBanks];
  logic     [CounterSlotW-1:0] busy_slot  [NumBanks];
  logic     [CounterSlotW-1:0] add_d1_slot[NumBanks];
  logic     [CounterSlotW-1:0] add_d2_slot[NumBanks];
  logic     [CounterSlotW-1:0] fire_slot  [NumBanks];
  command_t                    command    [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign claim_line[b]  = claim_line_i[b];
    assign busy_slot[b]   = busy_slot_i[b];
    assign add_d1_slot[b] = add_d1_slot_i[b];
    assign add_d2_slot[b] = add_d2_slot_i[b];
    assign fire_slot[b]   = fire_slot_i[b];
    assign command[b]     = command_i[b];
  end

  scn_event_claims u_claims (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .claim_i         (claim_i),
      .claim_line_i    (claim_line),
      .none_free_i     (none_free_i),
      .claim_grant_o   (claim_grant_o),
      .claim_any_o     (claim_any_o),
      .granted_line_o  (granted_line_o),
      .busy_slot_i     (busy_slot),
      .table_busy_i    (table_busy_i),
      .add_d1_i        (add_d1_i),
      .add_d1_slot_i   (add_d1_slot),
      .add_d2_i        (add_d2_i),
      .add_d2_slot_i   (add_d2_slot),
      .fire_i          (fire_i),
      .fire_slot_i     (fire_slot),
      .busy_o          (busy_o),
      .xfer_request_i  (xfer_request_i),
      .xfer_available_i(xfer_available_i),
      .xfer_released_i (xfer_released_i),
      .xfer_grant_o    (xfer_grant_o),
      .command_valid_i (command_valid_i),
      .command_poison_i(command_poison_i),
      .command_i       (command),
      .command_valid_o (command_valid_o),
      .command_o       (command_o)
  );

endmodule
