// In-order table of packets with bank ops in flight, completed when every op has answered.
module scn_ni_in_tracker
  import scn_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter bit UntilPop = 1'b0,  // a watched packet stays unlanded until it leaves
    localparam int unsigned IndexW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation at the head flit
    input  logic              push_i,
    input  logic              push_closed_i,  // no op will be issued
    output logic              full_o,
    output logic [IndexW-1:0] push_index_o,
    input  logic              push_epoch_i,   // region table epoch of the packet's lookup
    input  logic              push_watch_i,   // the packet will reach its bank under its lookup

    // Ops issued and closed
    input logic              issue_i,
    input logic [IndexW-1:0] issue_index_i,
    input logic              close_i,
    input logic [IndexW-1:0] close_index_i,

    // Responses
    input logic                    done_i,
    input logic       [IndexW-1:0] done_index_i,
    input bank_resp_e              done_resp_i,

    // Oldest packet
    output logic              head_valid_o,
    output logic [IndexW-1:0] head_index_o,
    output logic              head_ready_o,
    output logic              head_error_o,
    output logic              head_ecc_o,
    output logic              head_refused_o,  // a queue refused the op: not an error
    output logic              head_epoch_o,
    input  logic              pop_i,

    // Watched packets not yet answered, per epoch
    output logic [1:0] unlanded_o
);

  localparam int unsigned CountW = $clog2(MaxPacketFlits + 1) + 1;

  logic [Depth-1:0] used_q;
  logic [Depth-1:0] closed_q;
  logic [Depth-1:0] error_q;
  logic [Depth-1:0] ecc_q;
  logic [Depth-1:0] refused_q;
  logic [CountW-1:0] count_q[Depth];
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [Depth-1:0] epoch_q;
  logic [Depth-1:0] watch_q;
  logic [Depth-1:0] unlanded;

  assign full_o = used_q[tail_q];
  assign push_index_o = tail_q;
  assign head_valid_o = used_q[head_q];
  assign head_index_o = head_q;
  assign head_ready_o = used_q[head_q] && closed_q[head_q] && (count_q[head_q] == '0);
  assign head_error_o = error_q[head_q];
  assign head_ecc_o = ecc_q[head_q];
  assign head_refused_o = refused_q[head_q];
  assign head_epoch_o = epoch_q[head_q];

  // UNLANDED PACKETS
  for (genvar entry = 0; entry < Depth; entry++) begin : g_unlanded
    assign unlanded[entry] = used_q[entry] && watch_q[entry]
        && (UntilPop || !closed_q[entry] || (count_q[entry] != '0));
  end

  assign unlanded_o[0] = |(unlanded & ~epoch_q);
  assign unlanded_o[1] = |(unlanded & epoch_q);

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + IndexW'(1);
      end
      if (pop_i) begin
        head_q <= head_q + IndexW'(1);
      end
    end
  end

  // ENTRIES
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic inc;
    logic dec;

    assign inc = issue_i && (issue_index_i == IndexW'(entry));
    assign dec = done_i && (done_index_i == IndexW'(entry));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        used_q[entry]   <= 1'b0;
        closed_q[entry] <= 1'b0;
        error_q[entry]  <= 1'b0;
        ecc_q[entry]    <= 1'b0;
        refused_q[entry] <= 1'b0;
        count_q[entry]  <= '0;
        watch_q[entry]  <= 1'b0;
      end else if (push_i && (tail_q == IndexW'(entry))) begin
        watch_q[entry]  <= push_watch_i;
        used_q[entry]   <= 1'b1;
        closed_q[entry] <= push_closed_i;
        error_q[entry]  <= 1'b0;
        ecc_q[entry]    <= 1'b0;
        refused_q[entry] <= 1'b0;
        count_q[entry]  <= '0;
      end else begin
        if (pop_i && (head_q == IndexW'(entry))) begin
          used_q[entry] <= 1'b0;
        end
        if (close_i && (close_index_i == IndexW'(entry))) begin
          closed_q[entry] <= 1'b1;
        end
        if (dec) begin
          error_q[entry] <= error_q[entry] || (done_resp_i == BrspError);
          ecc_q[entry] <= ecc_q[entry] || (done_resp_i == BrspEcc);
          refused_q[entry] <= refused_q[entry] || (done_resp_i == BrspMiss);
        end
        count_q[entry] <= count_q[entry] + CountW'(inc) - CountW'(dec);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i && (tail_q == IndexW'(entry))) begin
        epoch_q[entry] <= push_epoch_i;
      end
    end
  end

endmodule
