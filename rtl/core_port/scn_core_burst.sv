// AXI address channel queue that hands out one beat of the head burst at a time.
module scn_core_burst
  import scn_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // ADDRESS CHANNEL
    input  logic [ CoreIdW-1:0] ax_id_i,
    input  logic [  PaddrW-1:0] ax_addr_i,
    input  logic [         7:0] ax_len_i,
    input  logic [         2:0] ax_size_i,
    input  logic [         1:0] ax_burst_i,
    input  logic [AxiUserW-1:0] ax_user_i,
    input  logic                ax_lock_i,
    input  logic                ax_valid_i,
    output logic                ax_ready_o,

    // HEAD BEAT
    output logic                beat_valid_o,
    output logic [ CoreIdW-1:0] beat_id_o,
    output logic [  PaddrW-1:0] beat_addr_o,
    output logic [         2:0] beat_size_o,
    output logic [AxiUserW-1:0] beat_user_o,
    output logic                beat_lock_o,
    output logic [RowBytes-1:0] beat_lanes_o,
    output logic                beat_first_o,
    output logic                beat_last_o,
    output logic                beat_bad_o,
    input  logic                beat_issue_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PageW = 12;
  localparam int unsigned BurstBytesW = 15;
  localparam logic [2:0] MaxSize = 3'(RowOffsetW);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // QUEUE STORAGE
  logic [ CoreIdW-1:0] id_q    [Depth];
  logic [  PaddrW-1:0] addr_q  [Depth];
  logic [         7:0] left_q  [Depth];  // beats after the current one
  logic [         2:0] size_q  [Depth];
  logic                wrap_q  [Depth];
  logic [   PageW-1:0] window_q[Depth];  // wrap window mask
  logic [AxiUserW-1:0] user_q  [Depth];
  logic                lock_q  [Depth];
  logic                first_q [Depth];
  logic                bad_q   [Depth];

  logic [    PtrW-1:0] head_q;
  logic [    PtrW-1:0] tail_q;
  logic [  CountW-1:0] count_q;

  logic                push;
  logic                pop;

  assign ax_ready_o = enable_i && rst_ni && (count_q != CountW'(Depth));
  assign push = ax_valid_i && ax_ready_o;

  // BURST CHECK AT THE HANDSHAKE
  logic [BurstBytesW-1:0] burst_bytes;
  logic [BurstBytesW-1:0] page_end;
  logic [      PageW-1:0] size_mask;
  logic [      PageW-1:0] aligned_low;
  logic                   wrap_len_ok;
  logic                   aligned;
  logic                   new_bad;

  assign burst_bytes = BurstBytesW'({1'b0, ax_len_i} + 9'd1) << ax_size_i;
  assign aligned_low = ax_addr_i[PageW-1:0] & ~size_mask;
  assign page_end = BurstBytesW'(aligned_low) + burst_bytes;
  assign wrap_len_ok = ax_len_i inside {8'd1, 8'd3, 8'd7, 8'd15};
  assign size_mask = (PageW'(1) << ax_size_i) - PageW'(1);
  assign aligned = (ax_addr_i[PageW-1:0] & size_mask) == '0;

  always_comb begin
    new_bad = 1'b0;
    if (ax_size_i > MaxSize) begin
      new_bad = 1'b1;
    end

    unique case (ax_burst_i)
      BurstIncr: begin
        if (page_end > BurstBytesW'(1 << PageW)) begin
          new_bad = 1'b1;
        end
      end
      BurstWrap: begin
        if (!wrap_len_ok || !aligned) begin
          new_bad = 1'b1;
        end
      end
      default: begin
        new_bad = 1'b1;  // FIXED and the reserved encoding
      end
    endcase
  end

  // HEAD BEAT
  // An empty queue shows the burst of this cycle's handshake, so its first beat can be taken in
  // the handshake cycle. The entry is still written and stays in the queue when the beat is not
  // its last.
  logic                empty;
  logic [ CoreIdW-1:0] head_id;
  logic [  PaddrW-1:0] head_addr;
  logic [         7:0] head_left;
  logic [         2:0] head_size;
  logic                head_wrap;
  logic [   PageW-1:0] head_window;
  logic [AxiUserW-1:0] head_user;
  logic                head_lock;
  logic                head_first;
  logic                head_bad;
  logic [   PageW-1:0] head_size_mask;
  logic [   PageW-1:0] next_low;
  logic [   PageW-1:0] head_low;

  assign empty = (count_q == '0);

  always_comb begin
    if (empty) begin
      head_id     = ax_id_i;
      head_addr   = ax_addr_i;
      head_left   = ax_len_i;
      head_size   = ax_size_i;
      head_wrap   = (ax_burst_i == BurstWrap);
      head_window = burst_bytes[PageW-1:0] - PageW'(1);
      head_user   = ax_user_i;
      head_lock   = ax_lock_i;
      head_first  = 1'b1;
      head_bad    = new_bad;
    end else begin
      head_id     = id_q[head_q];
      head_addr   = addr_q[head_q];
      head_left   = left_q[head_q];
      head_size   = size_q[head_q];
      head_wrap   = wrap_q[head_q];
      head_window = window_q[head_q];
      head_user   = user_q[head_q];
      head_lock   = lock_q[head_q];
      head_first  = first_q[head_q];
      head_bad    = bad_q[head_q];
    end
  end

  assign beat_valid_o = !empty || push;
  assign beat_id_o = head_id;
  assign beat_addr_o = head_addr;
  assign beat_size_o = head_size;
  assign beat_user_o = head_user;
  assign beat_lock_o = head_lock;
  assign beat_first_o = head_first;
  assign beat_last_o = (head_left == '0);
  assign beat_bad_o = head_bad;

  assign head_low = head_addr[PageW-1:0];
  assign head_size_mask = (PageW'(1) << head_size) - PageW'(1);

  // Byte lanes of the beat: its size block, from the start byte of an unaligned first beat
  always_comb begin
    logic [RowBytes-1:0] block;
    unique case (head_size)
      3'd0: block = RowBytes'(32'h0000_0001);
      3'd1: block = RowBytes'(32'h0000_0003);
      3'd2: block = RowBytes'(32'h0000_000f);
      3'd3: block = RowBytes'(32'h0000_00ff);
      3'd4: block = RowBytes'(32'h0000_ffff);
      default: block = '1;
    endcase
    beat_lanes_o = (block << (head_low[RowOffsetW-1:0] & ~head_size_mask[RowOffsetW-1:0]))
        & ({RowBytes{1'b1}} << head_low[RowOffsetW-1:0]);
  end

  // Next beat address: wrap inside the window, else step to the next aligned block
  always_comb begin
    logic [PageW-1:0] stepped;
    stepped = (head_low & ~head_size_mask) + head_size_mask + PageW'(1);
    if (head_wrap) begin
      next_low = (head_low & ~head_window) | (stepped & head_window);
    end else begin
      next_low = stepped;
    end
  end

  assign pop = beat_issue_i && beat_valid_o && beat_last_o;

  // QUEUE UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == PtrW'(Depth - 1)) ? '0 : tail_q + PtrW'(1);
      end
      if (pop) begin
        head_q <= (head_q == PtrW'(Depth - 1)) ? '0 : head_q + PtrW'(1);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // A burst pushed into an empty queue is its own head, so the step of a beat taken in the
  // handshake cycle overrides the pushed fields.
  always_ff @(posedge clk_i) begin
    if (push) begin
      id_q[tail_q] <= ax_id_i;
      addr_q[tail_q] <= ax_addr_i;
      left_q[tail_q] <= ax_len_i;
      size_q[tail_q] <= ax_size_i;
      wrap_q[tail_q] <= (ax_burst_i == BurstWrap);
      window_q[tail_q] <= burst_bytes[PageW-1:0] - PageW'(1);
      user_q[tail_q] <= ax_user_i;
      lock_q[tail_q] <= ax_lock_i;
      first_q[tail_q] <= 1'b1;
      bad_q[tail_q] <= new_bad;
    end
    if (beat_issue_i && beat_valid_o && !beat_last_o) begin
      addr_q[head_q][PageW-1:0] <= next_low;
      left_q[head_q] <= head_left - 8'd1;
      first_q[head_q] <= 1'b0;
    end
  end

endmodule
