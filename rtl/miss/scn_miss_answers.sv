// Answers of the miss unit to the core port: waiting loads parked per read slot and non-cacheable stores.
module scn_miss_answers
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CLAIMS
    input logic [NumBanks-1:0] claim_valid_i,
    input logic [NumBanks-1:0] claim_write_i,
    input logic [NumBanks-1:0] claim_maint_i,
    input logic [MshrSelW-1:0] claim_mshr_i [NumBanks],
    input logic                claim_row_i  [NumBanks],
    input logic [ ReqTagW-1:0] claim_rtag_i [NumBanks],

    // SLICES
    input  logic [MshrsPerBank-1:0] answerable_i   [NumBanks],
    input  logic [MshrsPerBank-1:0] answer_error_i [NumBanks],
    output logic [MshrsPerBank-1:0] loads_pending_o[NumBanks],
    input  logic [        RowW-1:0] buffer_row_i   [NumBanks][MshrsPerBank][RowsPerLine],
    input  logic                    store_done_i   [NumBanks],
    input  logic                    store_error_i  [NumBanks],
    input  logic [     ReqTagW-1:0] store_rtag_i   [NumBanks],
    output logic                    store_taken_o  [NumBanks],

    // CORE PORT
    output logic        valid_o,
    input  logic        ready_i,
    output remote_rsp_t rsp_o
);

  localparam int unsigned Mshrs = MshrsPerBank;
  localparam int unsigned LoadSlots = 16;  // the core port's read slots
  localparam int unsigned LoadSlotW = $clog2(LoadSlots);

  // WAITING LOADS
  // One entry per core read slot, so a slot can wait at most once.
  logic [LoadSlots-1:0] load_valid_q;
  logic [    BankW-1:0] load_bank_q  [LoadSlots];
  logic [ MshrSelW-1:0] load_mshr_q  [LoadSlots];
  logic                 load_row_q   [LoadSlots];
  logic [  ReqTagW-1:0] load_rtag_q  [LoadSlots];
  logic [LoadSlots-1:0] load_ready;
  logic [LoadSlots-1:0] load_claim   [ NumBanks];

  // Load claims are registered before they take a slot, so the T2 decision ends here. The registered
  // claim already holds its MSHR as a waiting load.
  logic [ NumBanks-1:0] park_valid_q;
  logic [ MshrSelW-1:0] park_mshr_q  [ NumBanks];
  logic                 park_row_q   [ NumBanks];
  logic [  ReqTagW-1:0] park_rtag_q  [ NumBanks];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
    end else begin
      park_valid_q <= claim_valid_i & ~claim_write_i & ~claim_maint_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      park_mshr_q[bank] <= claim_mshr_i[bank];
      park_row_q[bank]  <= claim_row_i[bank];
      park_rtag_q[bank] <= claim_rtag_i[bank];
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_load_claim
    always_comb begin
      load_claim[bank] = '0;
      if (park_valid_q[bank]) begin
        load_claim[bank][park_rtag_q[bank][LoadSlotW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LoadSlots; slot++) begin
      load_ready[slot] = load_valid_q[slot] && answerable_i[load_bank_q[slot]][load_mshr_q[slot]];
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int m = 0; m < Mshrs; m++) begin
        loads_pending_o[bank][m] = park_valid_q[bank] && (park_mshr_q[bank] == MshrSelW'(m));
        for (int slot = 0; slot < LoadSlots; slot++) begin
          if (load_valid_q[slot] && (load_bank_q[slot] == BankW'(bank))
              && (load_mshr_q[slot] == MshrSelW'(m))) begin
            loads_pending_o[bank][m] = 1'b1;
          end
        end
      end
    end
  end

  // ANSWER ARBITER, waiting loads and non-cacheable stores
  localparam int unsigned Answers = LoadSlots + NumBanks;
  localparam int unsigned AnswerW = $clog2(Answers);

  logic [  Answers-1:0] answer_request;
  logic                 answer_valid;
  logic [  AnswerW-1:0] answer_pick;
  logic                 answer_take;
  logic                 answer_load;
  logic [LoadSlotW-1:0] answer_slot;
  logic [    BankW-1:0] answer_bank;

  always_comb begin
    answer_request[LoadSlots-1:0] = load_ready;
    for (int bank = 0; bank < NumBanks; bank++) begin
      answer_request[LoadSlots+bank] = store_done_i[bank];
    end
  end

  scn_miss_arbiter #(
      .Width(Answers)
  ) u_answer_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(answer_request),
      .take_i   (answer_take),
      .valid_o  (answer_valid),
      .index_o  (answer_pick)
  );

  assign answer_take = answer_valid && ready_i;
  assign answer_load = (answer_pick < AnswerW'(LoadSlots));
  assign answer_slot = answer_pick[LoadSlotW-1:0];
  assign answer_bank = BankW'(answer_pick - AnswerW'(LoadSlots));

  assign valid_o = answer_valid;

  always_comb begin
    rsp_o = '0;
    if (answer_load) begin
      rsp_o.tag = load_rtag_q[answer_slot];
      rsp_o.error = answer_error_i[load_bank_q[answer_slot]][load_mshr_q[answer_slot]];
      rsp_o.data = buffer_row_i[load_bank_q[answer_slot]][load_mshr_q[answer_slot]][load_row_q[answer_slot]];
    end else begin
      rsp_o.tag   = store_rtag_i[answer_bank];
      rsp_o.error = store_error_i[answer_bank];
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_store_taken
    assign store_taken_o[bank] = answer_take && !answer_load && (answer_bank == BankW'(bank));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < LoadSlots; slot++) begin
        logic claimed;
        claimed = 1'b0;
        for (int bank = 0; bank < NumBanks; bank++) begin
          claimed |= load_claim[bank][slot];
        end
        if (claimed) begin
          load_valid_q[slot] <= 1'b1;
        end else if (answer_take && answer_load && (answer_slot == LoadSlotW'(slot))) begin
          load_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LoadSlots; slot++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (load_claim[bank][slot]) begin
          load_bank_q[slot] <= BankW'(bank);
          load_mshr_q[slot] <= park_mshr_q[bank];
          load_row_q[slot]  <= park_row_q[bank];
          load_rtag_q[slot] <= park_rtag_q[bank];
        end
      end
    end
  end

endmodule
