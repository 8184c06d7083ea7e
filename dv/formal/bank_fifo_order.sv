// Formal wrapper of the bank output FIFO: responses leave in push order, none lost or duplicated.
module bank_fifo_order
  import scn_pkg::*;
#(
    parameter int unsigned Depth = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [1:0] sample_i,
    input logic       pop_i,
    input logic       track_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned RspW = $bits(bank_rsp_t);
  localparam int unsigned Copies = (RspW + 1) / 2;

  // The FIFO never looks into a response, so a two-bit sample copied over every field tells any two
  // responses apart and keeps the solver's work small.
  logic      [2*Copies-1:0] spread;
  bank_rsp_t                data_i;

  assign spread = {Copies{sample_i}};
  assign data_i = bank_rsp_t'(spread[RspW-1:0]);

  logic      valid;
  bank_rsp_t data;
  logic      full;

  scn_bank_fifo #(
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .valid_o(valid),
      .data_o (data),
      .pop_i  (pop_i),
      .full_o (full)
  );

  // ENVIRONMENT
  // The first cycle is in reset, so the proof starts from the reset state.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!(push_i && full && !pop_i));
      assume (!pop_i || valid);
    end
  end

  // REFERENCE
  // One response, chosen by track_i at its push, is followed to its pop.
  logic      [CountW-1:0] held_q;
  logic                   tracking_q;
  bank_rsp_t              tracked_q;
  logic      [CountW-1:0] ahead_q;
  logic                   start;
  logic      [CountW-1:0] position;
  logic                   leaves;

  assign start    = !tracking_q && push_i && track_i;
  assign position = tracking_q ? ahead_q : held_q;
  assign leaves   = (tracking_q || start) && pop_i && (position == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q     <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else begin
      held_q <= held_q + CountW'(push_i) - CountW'(pop_i);
      if (leaves) begin
        tracking_q <= 1'b0;
      end else if (tracking_q || start) begin
        tracking_q <= 1'b1;
        ahead_q    <= position - CountW'(pop_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tracked_q <= data_i;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      assert (held_q <= CountW'(Depth));
      assert (valid == ((held_q != '0) || push_i));
      assert (full == (held_q == CountW'(Depth)));
      assert (!tracking_q || (ahead_q < held_q));
      if (leaves) begin
        assert (data == (tracking_q ? tracked_q : data_i));
      end
    end
  end

endmodule
