// Assertions on the probe sender: one flit per probe, each probe of a mask sent once, sent in order.
module scn_home_probe_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        probe_valid,
    input logic                        probe_ready,
    // Only the entry and the mask are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input probe_request_t              probe_request,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        probe_sent,
    input logic           [EntryW-1:0] probe_sent_entry,
    input logic                        flit_valid,
    input logic                        flit_ready,
    input flit_t                       flit,
    input home_counts_t                counts_o
);

  localparam int unsigned Owed = 2;  // requests the sender holds at most
  localparam int unsigned OwedW = $clog2(Owed + 1) + 1;
  localparam int unsigned ProbesW = $clog2(Owed * CachingTiles + 1) + 1;

  // Checks start at the first reset, as state is random before it. The flag's initial value is testbench
  // state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  logic take;
  logic fire;

  assign take = probe_valid && probe_ready;
  assign fire = flit_valid && flit_ready;

  // HELD OFFERS
  // The sender samples a request only when it takes it, so only its own flit is held.
  logic  flit_waiting_q;
  flit_t flit_q;

  always_ff @(posedge clk_i) begin
    flit_waiting_q <= rst_ni && flit_valid && !flit_ready;
    flit_q         <= flit;
  end

  a_flit_held :
  assert property (flit_waiting_q |-> flit_valid && flit == flit_q)
  else $error("home_probe: probe flit changed before it was taken");

  // FLITS
  // Only the probe's own fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  coh_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header = coh_header_t'(flit.data);

  a_single_flit :
  assert property (flit_valid |-> flit.head && flit.tail && !flit.poison)
  else $error("home_probe: probe is not one clean flit");

  a_probe_opcode :
  assert property (flit_valid |-> header.opcode == OpCohProbe
      && (header.sub_op == SubProbeShare || header.sub_op == SubProbeInv)
      && header.target[LineOffsetW-1:0] == '0 && header.length == '0)
  else $error("home_probe: flit is no probe of a line");

  a_counted :
  assert property (counts_o.probe == fire && counts_o.gets == 1'b0 && counts_o.getm == 1'b0
      && counts_o.putm == 1'b0 && counts_o.putm_stale == 1'b0 && counts_o.eviction == 1'b0
      && counts_o.read == 1'b0 && counts_o.write == 1'b0)
  else $error("home_probe: probe count differs from the probes sent");

  // ONCE EACH
  // Probes owed are the set bits of the masks taken; every one leaves once, and the last request's sent
  // comes when none is left.
  logic [OwedW-1:0] requests_q;
  logic [ProbesW-1:0] probes_q;
  logic [EntryW-1:0] held_q[Owed];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      requests_q <= '0;
      probes_q   <= '0;
    end else begin
      requests_q <= requests_q + OwedW'(take) - OwedW'(probe_sent);
      probes_q <= probes_q + (take ? ProbesW'($countones(
          probe_request.mask
      )) : '0) - ProbesW'(fire);
    end
  end

  // Entries of the requests held, oldest first.
  always_ff @(posedge clk_i) begin
    if (probe_sent) begin
      held_q[0] <= (take && requests_q == OwedW'(1)) ? probe_request.entry : held_q[1];
      if (take && requests_q == OwedW'(2)) begin
        held_q[1] <= probe_request.entry;
      end
    end else if (take) begin
      if (requests_q == '0) begin
        held_q[0] <= probe_request.entry;
      end else begin
        held_q[1] <= probe_request.entry;
      end
    end
  end

  a_requests_bound :
  assert property (requests_q <= OwedW'(Owed))
  else $error("home_probe: more requests held than the sender has room for");

  a_sent_owed :
  assert property (probe_sent |-> requests_q != '0)
  else $error("home_probe: sent with no request held");

  a_sent_in_order :
  assert property (probe_sent |-> probe_sent_entry == held_q[0])
  else $error("home_probe: sent names another entry than the oldest request");

  a_probe_owed :
  assert property (fire |-> probes_q != '0)
  else $error("home_probe: probe sent beyond its masks");

  a_all_sent :
  assert property (probe_sent && requests_q == OwedW'(1) |-> probes_q == ProbesW'(fire))
  else $error("home_probe: last request counted as sent with probes still owed");

  // COVER POINTS
  c_back_to_back :
  cover property (probe_sent && take);
  c_held :
  cover property (flit_waiting_q);
  c_sixteen :
  cover property (take && probe_request.mask == '1);

endmodule

bind scn_home_probe scn_home_probe_checker u_home_probe_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .probe_valid     (probe.valid),
    .probe_ready     (probe.ready),
    .probe_request   (probe.request),
    .probe_sent      (probe.sent),
    .probe_sent_entry(probe.sent_entry),
    .flit_valid      (flit_out.valid),
    .flit_ready      (flit_out.ready),
    .flit            (flit_out.flit),
    .counts_o        (counts_o)
);
