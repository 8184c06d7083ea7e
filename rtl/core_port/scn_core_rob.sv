// Read reorder buffer: row slots allocated at issue, returned per AXI ID in issue order.
module scn_core_rob
  import scn_pkg::*;
#(
    parameter  int unsigned Slots = 16,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION AT ISSUE
    output logic               alloc_ready_o,
    output logic [  SlotW-1:0] alloc_slot_o,
    input  logic               alloc_i,
    input  logic [CoreIdW-1:0] alloc_id_i,
    input  logic               alloc_last_i,
    input  logic               alloc_fault_i,  // answered at issue with SLVERR

    // BANK RETURN
    input logic             bank_valid_i,
    input logic [SlotW-1:0] bank_slot_i,
    input logic             bank_error_i,
    input logic [ RowW-1:0] bank_data_i,

    // REMOTE RETURN
    input logic             remote_valid_i,
    input logic [SlotW-1:0] remote_slot_i,
    input logic             remote_error_i,
    input logic [ RowW-1:0] remote_data_i,

    // R CHANNEL
    output logic [ CoreIdW-1:0] r_id_o,
    output logic [AxiDataW-1:0] r_data_o,
    output logic [         1:0] r_resp_o,
    output logic                r_last_o,
    output logic                r_valid_o,
    input  logic                r_ready_i
);

  localparam int unsigned NumIds = 1 << CoreIdW;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // SLOT STATE
  logic [  Slots-1:0] busy_q;
  logic [  Slots-1:0] done_q;
  logic [  Slots-1:0] error_q;
  logic [  Slots-1:0] last_q;
  logic [CoreIdW-1:0] id_q         [ Slots];

  // The row buffer is 4,096 bits of flops because the R register needs a same-cycle read.
  logic [   RowW-1:0] data_q       [ Slots];

  // PER-ID ISSUE ORDER
  logic [  SlotW-1:0] order_q      [NumIds] [Slots];
  logic [  SlotW-1:0] order_head_q [NumIds];
  logic [  SlotW-1:0] order_tail_q [NumIds];
  logic [ CountW-1:0] order_count_q[NumIds];

  // FREE SLOT
  always_comb begin
    alloc_ready_o = 1'b0;
    alloc_slot_o  = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        alloc_ready_o = 1'b1;
        alloc_slot_o  = SlotW'(slot);
      end
    end
  end

  // HEADS READY FOR R
  logic [ NumIds-1:0] head_ready;
  logic [  SlotW-1:0] head_slot  [NumIds];
  logic [CoreIdW-1:0] rr_q;
  logic               pick_valid;
  logic [CoreIdW-1:0] pick_id;
  logic               bypass;
  logic               r_load;
  logic [  SlotW-1:0] r_slot;

  always_comb begin
    for (int id = 0; id < NumIds; id++) begin
      head_slot[id]  = order_q[id][order_head_q[id]];
      head_ready[id] = (order_count_q[id] != '0) && done_q[head_slot[id]];
    end
  end

  // Round robin from the ID after the last one served
  always_comb begin
    pick_valid = 1'b0;
    pick_id    = '0;
    for (int step = NumIds; step >= 1; step--) begin
      if (head_ready[CoreIdW'(rr_q+CoreIdW'(step))]) begin
        pick_valid = 1'b1;
        pick_id    = CoreIdW'(rr_q + CoreIdW'(step));
      end
    end
  end

  // A bank row that is the next beat due for its ID skips the buffer.
  assign bypass = bank_valid_i && busy_q[bank_slot_i] && !done_q[bank_slot_i]
      && (head_slot[id_q[bank_slot_i]] == bank_slot_i);

  assign r_load = (!r_valid_o || r_ready_i) && (pick_valid || bypass);
  assign r_slot = pick_valid ? head_slot[pick_id] : bank_slot_i;

  // R REGISTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_valid_o <= 1'b0;
      rr_q      <= '0;
    end else begin
      if (r_load) begin
        r_valid_o <= 1'b1;
        rr_q      <= id_q[r_slot];
      end else if (r_ready_i) begin
        r_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) begin
      r_id_o   <= id_q[r_slot];
      r_last_o <= last_q[r_slot];
      if (pick_valid) begin
        r_data_o <= data_q[r_slot];
        r_resp_o <= error_q[r_slot] ? RespSlvErr : RespOkay;
      end else begin
        r_data_o <= bank_data_i;
        r_resp_o <= bank_error_i ? RespSlvErr : RespOkay;
      end
    end
  end

  // SLOT UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
    end else begin
      if (alloc_i) begin
        busy_q[alloc_slot_o] <= 1'b1;
        done_q[alloc_slot_o] <= alloc_fault_i;
      end
      if (bank_valid_i) begin
        done_q[bank_slot_i] <= 1'b1;
      end
      if (remote_valid_i) begin
        done_q[remote_slot_i] <= 1'b1;
      end
      if (r_load) begin
        busy_q[r_slot] <= 1'b0;
        done_q[r_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      id_q[alloc_slot_o]    <= alloc_id_i;
      last_q[alloc_slot_o]  <= alloc_last_i;
      error_q[alloc_slot_o] <= alloc_fault_i;
      data_q[alloc_slot_o]  <= '0;
    end
    if (bank_valid_i) begin
      error_q[bank_slot_i] <= bank_error_i;
      data_q[bank_slot_i]  <= bank_data_i;
    end
    if (remote_valid_i) begin
      error_q[remote_slot_i] <= remote_error_i;
      data_q[remote_slot_i]  <= remote_data_i;
    end
  end

  // ORDER FIFOS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        order_head_q[id]  <= '0;
        order_tail_q[id]  <= '0;
        order_count_q[id] <= '0;
      end
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        logic push;
        logic pop;
        push = alloc_i && (alloc_id_i == CoreIdW'(id));
        pop  = r_load && (id_q[r_slot] == CoreIdW'(id));
        if (push) begin
          order_tail_q[id] <= order_tail_q[id] + SlotW'(1);
        end
        if (pop) begin
          order_head_q[id] <= order_head_q[id] + SlotW'(1);
        end
        order_count_q[id] <= order_count_q[id] + CountW'(push) - CountW'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      order_q[alloc_id_i][order_tail_q[alloc_id_i]] <= alloc_slot_o;
    end
  end

endmodule
