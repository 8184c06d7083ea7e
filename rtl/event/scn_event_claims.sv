// Counter and transfer slot claims of the tag pipes, their busy answers and the command to NI-out.
module scn_event_claims
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COUNTER SLOT CLAIMS
    input  logic [NumBanks-1:0] claim_i,
    input  logic [  PaddrW-1:0] claim_line_i  [NumBanks],
    input  logic [    WayW-1:0] claim_way_i   [NumBanks],
    input  logic                none_free_i,
    output logic [NumBanks-1:0] claim_grant_o,
    output logic                claim_any_o,
    output logic [  PaddrW-1:0] granted_line_o,
    output logic [    WayW-1:0] granted_way_o,

    // BUSY SLOTS
    input  logic [CounterSlotW-1:0] busy_slot_i  [NumBanks],
    input  logic [    NumBanks-1:0] table_busy_i,
    input  logic [    NumBanks-1:0] add_d1_i,
    input  logic [CounterSlotW-1:0] add_d1_slot_i[NumBanks],
    input  logic [    NumBanks-1:0] add_d2_i,
    input  logic [CounterSlotW-1:0] add_d2_slot_i[NumBanks],
    input  logic [    NumBanks-1:0] fire_i,
    input  logic [CounterSlotW-1:0] fire_slot_i  [NumBanks],
    output logic [    NumBanks-1:0] busy_o,

    // TRANSFER SLOTS
    input  logic [NumBanks-1:0] xfer_request_i,
    input  logic                xfer_available_i,
    input  logic                xfer_released_i,
    output logic [NumBanks-1:0] xfer_grant_o,

    // COMMANDS
    input  logic     [NumBanks-1:0] command_valid_i,
    input  logic     [NumBanks-1:0] command_poison_i,
    input  command_t                command_i       [NumBanks],
    output logic                    command_valid_o,
    output command_t                command_o
);

  localparam int unsigned XferCountW = $clog2(NumXferSlots + 1);

  // COUNTER SLOT CLAIMS
  scn_event_arbiter #(
      .Width(NumBanks)
  ) u_claim_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(claim_i),
      .enable_i (!none_free_i),
      .grant_o  (claim_grant_o)
  );

  assign claim_any_o = (claim_grant_o != '0);

  always_comb begin
    granted_line_o = '0;
    granted_way_o  = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (claim_grant_o[bank]) begin
        granted_line_o |= claim_line_i[bank];
        granted_way_o |= claim_way_i[bank];
      end
    end
  end

  // BUSY SLOTS
  // A counter line lives in one bank, so only that bank's adds can still fire its slot.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_busy
    logic add_busy;

    assign add_busy = (add_d1_i[bank] && (add_d1_slot_i[bank] == busy_slot_i[bank]))
        || (add_d2_i[bank] && (add_d2_slot_i[bank] == busy_slot_i[bank]))
        || (fire_i[bank] && (fire_slot_i[bank] == busy_slot_i[bank]));

    assign busy_o[bank] = table_busy_i[bank] || add_busy;
  end

  // TRANSFER SLOTS
  // A claim holds a transfer slot until NI-out releases it; a poisoned command never reaches NI-out and
  // hands its slot back here.
  logic [XferCountW-1:0] xfer_free;
  logic                  xfer_taken;
  logic                  command_dropped;

  scn_event_arbiter #(
      .Width(NumBanks)
  ) u_xfer_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(xfer_request_i),
      .enable_i ((xfer_free != '0) && xfer_available_i),
      .grant_o  (xfer_grant_o)
  );

  assign xfer_taken = (xfer_grant_o != '0);
  assign command_dropped = |(command_valid_i & command_poison_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      xfer_free <= XferCountW'(NumXferSlots);
    end else begin
      xfer_free <= xfer_free - XferCountW'(xfer_taken) + XferCountW'(xfer_released_i)
          + XferCountW'(command_dropped);
    end
  end

  // COMMANDS
  // Transfer claims are granted one a cycle and every pipe takes equally long from T2 to D3, so at most
  // one command arrives per cycle.
  logic [NumBanks-1:0] command_live;

  assign command_live = command_valid_i & ~command_poison_i;

  always_comb begin
    command_o = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (command_live[bank]) begin
        command_o |= command_i[bank];
      end
    end
  end

  assign command_valid_o = (command_live != '0);

endmodule
