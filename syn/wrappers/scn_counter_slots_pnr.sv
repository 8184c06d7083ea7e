// Counter slots of the event unit with the per-bank slot numbers as packed flat ports, a layout top.
module scn_counter_slots_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CLAIMS
    input  logic                    claim_i,
    input  logic [      PaddrW-1:0] claim_line_i,
    input  logic [        WayW-1:0] claim_way_i,
    output logic [CounterSlotW-1:0] free_slot_o,
    output logic                    none_free_o,

    // RELEASES, FIRES AND BUSY QUERIES
    input  logic [NumBanks-1:0]                   release_i,
    input  logic [NumBanks-1:0][CounterSlotW-1:0] release_slot_i,
    input  logic [NumBanks-1:0]                   drop_i,
    input  logic [NumBanks-1:0][    BankSetW-1:0] drop_set_i,
    input  logic [NumBanks-1:0][        WayW-1:0] drop_way_i,
    output logic [NumBanks-1:0]                   dropped_o,
    input  logic [NumBanks-1:0]                   fire_i,
    input  logic [NumBanks-1:0][CounterSlotW-1:0] fire_slot_i,
    input  logic [NumBanks-1:0][CounterSlotW-1:0] busy_slot_i,
    output logic [NumBanks-1:0]                   busy_o,

    // DRAIN
    output logic                       notify_valid_o,
    input  logic                       notify_ready_i,
    output notify_t                    notify_o,
    input  logic                       notify_done_i,
    input  logic    [CounterSlotW-1:0] notify_done_slot_i,
    output logic                       overflow_o,
    output logic    [      PaddrW-1:0] overflow_line_o
);

  logic [CounterSlotW-1:0] release_slot[NumBanks];
  logic [CounterSlotW-1:0] fire_slot   [NumBanks];
  logic [CounterSlotW-1:0] busy_slot   [NumBanks];
  logic [    BankSetW-1:0] drop_set    [NumBanks];
  logic [        WayW-1:0] drop_way    [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign release_slot[b] = release_slot_i[b];
    assign fire_slot[b]    = fire_slot_i[b];
    assign busy_slot[b]    = busy_slot_i[b];
    assign drop_set[b]     = drop_set_i[b];
    assign drop_way[b]     = drop_way_i[b];
  end

  scn_counter_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .claim_i           (claim_i),
      .claim_line_i      (claim_line_i),
      .claim_way_i       (claim_way_i),
      .free_slot_o       (free_slot_o),
      .none_free_o       (none_free_o),
      .release_i         (release_i),
      .release_slot_i    (release_slot),
      .drop_i            (drop_i),
      .drop_set_i        (drop_set),
      .drop_way_i        (drop_way),
      .dropped_o         (dropped_o),
      .fire_i            (fire_i),
      .fire_slot_i       (fire_slot),
      .busy_slot_i       (busy_slot),
      .busy_o            (busy_o),
      .notify_valid_o    (notify_valid_o),
      .notify_ready_i    (notify_ready_i),
      .notify_o          (notify_o),
      .notify_done_i     (notify_done_i),
      .notify_done_slot_i(notify_done_slot_i),
      .overflow_o        (overflow_o),
      .overflow_line_o   (overflow_line_o)
  );

endmodule
