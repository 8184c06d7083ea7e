// Write burst tracker: counts the answers of every issued beat and orders BRESP per AXI ID.
module scn_core_write
  import scn_pkg::*;
#(
    parameter  int unsigned Entries = 8,
    localparam int unsigned EntryW  = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    output logic               alloc_ready_o,  // an entry is free for a new burst
    output logic [ EntryW-1:0] entry_o,        // entry of the beat at issue
    input  logic               issue_i,
    input  logic               issue_first_i,
    input  logic               issue_last_i,
    input  logic [CoreIdW-1:0] issue_id_i,
    input  logic               issue_fault_i,  // answered at issue with SLVERR
    input  logic               issue_okay_i,   // answered at issue with OKAY

    // BANK RETURN
    input logic              bank_valid_i,
    input logic [EntryW-1:0] bank_entry_i,
    input logic              bank_error_i,

    // REMOTE RETURN
    input logic              remote_valid_i,
    input logic [EntryW-1:0] remote_entry_i,
    input logic              remote_error_i,

    // B CHANNEL
    output logic [CoreIdW-1:0] b_id_o,
    output logic [        1:0] b_resp_o,
    output logic               b_valid_o,
    input  logic               b_ready_i
);

  localparam int unsigned NumIds = 1 << CoreIdW;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned PendingW = 9;  // up to 256 beats
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ENTRY STATE
  logic [ Entries-1:0] busy_q;
  logic [ Entries-1:0] issued_q;  // last beat issued
  logic [ Entries-1:0] error_q;
  logic [PendingW-1:0] pending_q                     [Entries];
  logic [  EntryW-1:0] current_q;

  // PER-ID ISSUE ORDER
  logic [  EntryW-1:0] order_q                       [ NumIds] [Entries];
  logic [  EntryW-1:0] order_head_q                  [ NumIds];
  logic [  EntryW-1:0] order_tail_q                  [ NumIds];
  logic [  CountW-1:0] order_count_q                 [ NumIds];

  // FREE ENTRY
  logic [  EntryW-1:0] free_entry;

  always_comb begin
    alloc_ready_o = 1'b0;
    free_entry    = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!busy_q[entry]) begin
        alloc_ready_o = 1'b1;
        free_entry    = EntryW'(entry);
      end
    end
  end

  assign entry_o = issue_first_i ? free_entry : current_q;

  // HEADS READY FOR B
  logic [ NumIds-1:0] head_ready;
  logic [ EntryW-1:0] head_entry [NumIds];
  logic [CoreIdW-1:0] rr_q;
  logic               pick_valid;
  logic [CoreIdW-1:0] pick_id;
  logic               b_load;
  logic [ EntryW-1:0] b_entry;

  always_comb begin
    for (int id = 0; id < NumIds; id++) begin
      head_entry[id] = order_q[id][order_head_q[id]];
      head_ready[id] = (order_count_q[id] != '0) && issued_q[head_entry[id]]
          && (pending_q[head_entry[id]] == '0);
    end
  end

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

  assign b_load  = (!b_valid_o || b_ready_i) && pick_valid;
  assign b_entry = head_entry[pick_id];

  // B REGISTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_o <= 1'b0;
      rr_q      <= '0;
    end else begin
      if (b_load) begin
        b_valid_o <= 1'b1;
        rr_q      <= pick_id;
      end else if (b_ready_i) begin
        b_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_id_o   <= pick_id;
      b_resp_o <= error_q[b_entry] ? RespSlvErr : RespOkay;
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      issued_q  <= '0;
      error_q   <= '0;
      current_q <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        pending_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        logic hit_issue;
        logic add;
        logic take_bank;
        logic take_remote;
        hit_issue = issue_i && (entry_o == EntryW'(entry));
        add = hit_issue && !issue_fault_i && !issue_okay_i;
        take_bank = bank_valid_i && (bank_entry_i == EntryW'(entry));
        take_remote = remote_valid_i && (remote_entry_i == EntryW'(entry));

        if (hit_issue && issue_first_i) begin
          busy_q[entry]   <= 1'b1;
          issued_q[entry] <= issue_last_i;
          error_q[entry]  <= issue_fault_i;
        end else begin
          if (hit_issue && issue_last_i) begin
            issued_q[entry] <= 1'b1;
          end
          if ((hit_issue && issue_fault_i) || (take_bank && bank_error_i)
              || (take_remote && remote_error_i)) begin
            error_q[entry] <= 1'b1;
          end
        end

        pending_q[entry] <= pending_q[entry] + PendingW'(add) - PendingW'(take_bank)
            - PendingW'(take_remote);

        if (b_load && (b_entry == EntryW'(entry))) begin
          busy_q[entry]   <= 1'b0;
          issued_q[entry] <= 1'b0;
        end
      end

      if (issue_i && issue_first_i) begin
        current_q <= free_entry;
      end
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
        push = issue_i && issue_first_i && (issue_id_i == CoreIdW'(id));
        pop  = b_load && (pick_id == CoreIdW'(id));
        if (push) begin
          order_tail_q[id] <= order_tail_q[id] + EntryW'(1);
        end
        if (pop) begin
          order_head_q[id] <= order_head_q[id] + EntryW'(1);
        end
        order_count_q[id] <= order_count_q[id] + CountW'(push) - CountW'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i && issue_first_i) begin
      order_q[issue_id_i][order_tail_q[issue_id_i]] <= free_entry;
    end
  end

endmodule
