// Link of the memory tile: request, reply and probe classes each way, with no loopback.
module scn_home_link
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned MaxCredits = 31,  // the network returns at most this many per class
    localparam int unsigned CreditW = $clog2(MaxCredits + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // LINK OUT
    output logic                   noc_out_valid,
    output logic [ HomeClassW-1:0] noc_out_class,
    output logic                   noc_out_head,
    output logic                   noc_out_tail,
    output logic                   noc_out_poison,
    output logic [      FlitW-1:0] noc_out_data,
    input  logic [HomeClasses-1:0] noc_out_credit,

    // LINK IN
    input  logic                   noc_in_valid,
    input  logic [ HomeClassW-1:0] noc_in_class,
    input  logic                   noc_in_head,
    input  logic                   noc_in_tail,
    input  logic                   noc_in_poison,
    input  logic [      FlitW-1:0] noc_in_data,
    output logic [HomeClasses-1:0] noc_in_credit,

    // HOME SIDE
    scn_flit_if.sink   reply_out,
    scn_flit_if.sink   probe_out,
    scn_flit_if.source request_in,
    scn_flit_if.source reply_in,
    scn_flit_if.source probe_in,

    // A flit of class 3, dropped here and logged by the input
    output logic  bad_class_o,
    output flit_t bad_class_flit_o
);

  localparam int unsigned BufferCountW = $clog2(NocBufferFlits + 1);
  localparam int unsigned Senders = 2;  // reply and probe
  localparam int unsigned SendReply = 0;
  localparam int unsigned SendProbe = 1;

  // INPUT SIDE
  flit_t                    noc_in_flit;
  logic  [ HomeClasses-1:0] buffer_push;
  logic  [ HomeClasses-1:0] buffer_valid;
  flit_t                    buffer_flit   [HomeClasses];
  logic  [ HomeClasses-1:0] buffer_pop;
  logic  [ HomeClasses-1:0] buffer_full;
  logic  [ HomeClasses-1:0] buffer_credit;
  logic  [BufferCountW-1:0] buffer_count  [HomeClasses];
  logic  [BufferCountW-1:0] credits_owed  [HomeClasses];
  logic  [ HomeClasses-1:0] buffer_ready;

  // The class field of flit_t is one bit wide, so the class travels by port only.
  assign noc_in_flit.cls    = ClassRequest;
  assign noc_in_flit.head   = noc_in_head;
  assign noc_in_flit.tail   = noc_in_tail;
  assign noc_in_flit.poison = noc_in_poison;
  assign noc_in_flit.data   = noc_in_data;

  assign noc_in_credit      = rst_ni ? buffer_credit : '0;

  for (genvar c = 0; c < HomeClasses; c++) begin : g_in
    assign buffer_push[c] = noc_in_valid && (noc_in_class == HomeClassW'(c));

    scn_noc_in_buffer u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_i(init_done_i),
        .push_i     (buffer_push[c]),
        .flit_i     (noc_in_flit),
        .pop_i      (buffer_pop[c]),
        .valid_o    (buffer_valid[c]),
        .flit_o     (buffer_flit[c]),
        .full_o     (buffer_full[c]),
        .credit_o   (buffer_credit[c]),
        .count_o    (buffer_count[c]),
        .owed_o     (credits_owed[c])
    );

    assign buffer_pop[c] = buffer_valid[c] && init_done_i && buffer_ready[c];
  end

  assign request_in.valid = buffer_valid[HomeClassRequest] && init_done_i;
  assign request_in.flit = buffer_flit[HomeClassRequest];
  assign buffer_ready[HomeClassRequest] = request_in.ready;
  assign reply_in.valid = buffer_valid[HomeClassReply] && init_done_i;
  assign reply_in.flit = buffer_flit[HomeClassReply];
  assign buffer_ready[HomeClassReply] = reply_in.ready;
  assign probe_in.valid = buffer_valid[HomeClassProbe] && init_done_i;
  assign probe_in.flit = buffer_flit[HomeClassProbe];
  assign buffer_ready[HomeClassProbe] = probe_in.ready;

  // CLASS 3
  assign bad_class_o = rst_ni && init_done_i && noc_in_valid
      && (noc_in_class == HomeClassW'(HomeClasses));
  assign bad_class_flit_o = noc_in_flit;

  // OUTPUT SIDE
  logic  [Senders-1:0] send_valid;
  flit_t               send_flit                                      [    Senders];
  logic  [Senders-1:0] send_ready;
  logic  [Senders-1:0] send_open_q;  // head taken, tail not yet
  logic  [Senders-1:0] want;
  logic  [Senders-1:0] grant;
  logic                hold;
  logic                last_q;  // sender of the last flit on the link
  logic  [CreditW-1:0] credit_q                                       [HomeClasses];
  logic  [Senders-1:0] sender_credit;
  // The link class comes from the grant, not from the flit's own class field.
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t               sent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                link_valid_q;
  logic                link_head_q;
  logic                link_tail_q;
  logic                link_poison_q;
  logic  [  FlitW-1:0] link_data_q;

  assign send_valid[SendReply] = reply_out.valid;
  assign send_flit[SendReply] = reply_out.flit;
  assign reply_out.ready = send_ready[SendReply];
  assign send_valid[SendProbe] = probe_out.valid;
  assign send_flit[SendProbe] = probe_out.flit;
  assign probe_out.ready = send_ready[SendProbe];

  assign sender_credit[SendReply] = credit_q[HomeClassReply] != '0;
  assign sender_credit[SendProbe] = credit_q[HomeClassProbe] != '0;
  assign want = send_valid & sender_credit & {Senders{init_done_i}};

  // LINK GRANT
  // The sender of the last flit keeps the link while its packet is open and it can send; otherwise
  // the other sender goes first, so the two alternate between packets and neither waits for the other.
  assign hold = send_open_q[last_q] && want[last_q];

  always_comb begin
    grant = '0;
    if (hold) begin
      grant[last_q] = 1'b1;
    end else if (want[!last_q]) begin
      grant[!last_q] = 1'b1;
    end else if (want[last_q]) begin
      grant[last_q] = 1'b1;
    end
  end

  assign send_ready = grant;
  assign sent = grant[SendProbe] ? send_flit[SendProbe] : send_flit[SendReply];

  // CREDITS
  // Request credits are counted and never used, as the memory tile sends no request.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < HomeClasses; c++) begin
        credit_q[c] <= '0;
      end
    end else begin
      credit_q[HomeClassRequest] <= credit_q[HomeClassRequest]
          + CreditW'(noc_out_credit[HomeClassRequest]);
      credit_q[HomeClassReply] <= credit_q[HomeClassReply] + CreditW'(noc_out_credit[HomeClassReply])
          - CreditW'(grant[SendReply]);
      credit_q[HomeClassProbe] <= credit_q[HomeClassProbe] + CreditW'(noc_out_credit[HomeClassProbe])
          - CreditW'(grant[SendProbe]);
    end
  end

  // PACKET STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      send_open_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Senders; s++) begin
        if (grant[s]) begin
          send_open_q[s] <= !send_flit[s].tail;
        end
      end
    end
  end

  // LINK REGISTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_valid_q  <= 1'b0;
      last_q        <= 1'b0;
      link_head_q   <= 1'b0;
      link_tail_q   <= 1'b0;
      link_poison_q <= 1'b0;
    end else begin
      link_valid_q <= |grant;
      if (|grant) begin
        last_q        <= grant[SendProbe];
        link_head_q   <= sent.head;
        link_tail_q   <= sent.tail;
        link_poison_q <= sent.poison;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      link_data_q <= sent.data;
    end
  end

  // Valid and credits are gated by the reset itself, so the link closes in the first cycle of reset.
  assign noc_out_valid  = rst_ni && link_valid_q;
  assign noc_out_class  = last_q ? HomeClassProbe : HomeClassReply;
  assign noc_out_head   = link_head_q;
  assign noc_out_tail   = link_tail_q;
  assign noc_out_poison = link_poison_q;
  assign noc_out_data   = link_data_q;

endmodule
