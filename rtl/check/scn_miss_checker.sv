// Assertions on the miss unit: memory port handshakes and IDs, MSHR claims, waiting loads, answers.
module scn_miss_checker
  import scn_pkg::*;
#(
    parameter int unsigned NumSlots = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // MEMORY PORT
    input logic [  MemIdW-1:0] m_axi_awid,
    input logic [  PaddrW-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic [         3:0] m_axi_awcache,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [AxiDataW-1:0] m_axi_wdata,
    input logic [AxiStrbW-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [  MemIdW-1:0] m_axi_bid,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [  MemIdW-1:0] m_axi_arid,
    input logic [  PaddrW-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic [         3:0] m_axi_arcache,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [  MemIdW-1:0] m_axi_rid,
    input logic                m_axi_rlast,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,

    // CLAIMS
    input logic        [    NumBanks-1:0] claim_valid,
    input logic        [    NumBanks-1:0] claim_alloc,
    input logic        [    NumBanks-1:0] claim_write,
    input logic        [    NumBanks-1:0] claim_maint,
    input line_state_e                    claim_victim  [NumBanks],
    input logic        [     NumWays-1:0] claim_blocked [NumBanks],
    input logic        [        WayW-1:0] claim_way     [NumBanks],
    input logic                           claim_uncached[NumBanks],
    input logic        [    MshrSelW-1:0] claim_mshr    [NumBanks],
    input mshr_view_t  [MshrsPerBank-1:0] claim_view    [NumBanks],
    input logic        [    NumSlots-1:0] load_claim    [NumBanks],
    input logic        [    NumSlots-1:0] load_valid_q,

    // ANSWERS AND BANK OPS
    input logic answer_valid,
    input logic answer_take,
    input logic op_grant_valid,
    input logic op_take,
    input logic [$clog2(NumBanks + 2)-1:0] op_grant,
    input bank_req_t op_req[NumBanks],

    // ERROR REPORTS
    input logic [NumBanks-1:0] read_error,
    input logic [NumBanks-1:0] write_error,
    input logic                read_report_valid_q,
    input logic                write_report_valid_q
);

  localparam int unsigned MissIds = 1 << MshrW;
  localparam int unsigned LineW = PaddrW - LineOffsetW;

  // The initial value only holds the checks off until the first reset; it is not design state.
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

  // HANDSHAKES
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arcache}
  ))
  else $error("miss unit: AR changed before ARREADY");

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awcache}
  ))
  else $error("miss unit: AW changed before AWREADY");

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("miss unit: W changed before WREADY");

  a_responses_sink :
  assert property (m_axi_rready && m_axi_bready)
  else $error("miss unit: a response was held back");

  a_answer_hold :
  assert property (answer_valid && !answer_take |=> answer_valid)
  else $error("miss unit: core answer withdrawn");

  a_op_hold :
  assert property (op_grant_valid && !op_take |=> op_grant_valid)
  else $error("miss unit: bank op withdrawn");

  // MISS UNIT IDS
  // One read and one write per ID in flight; a line or one beat; no read of a line being written.
  logic [MissIds-1:0] read_busy_q;
  logic [MissIds-1:0] write_busy_q;
  logic [  LineW-1:0] write_line_q    [MissIds];
  logic               ar_miss;
  logic               aw_miss;
  logic               read_hits_write;

  assign ar_miss = m_axi_arvalid && m_axi_arready && !m_axi_arid[MemIdW-1];
  assign aw_miss = m_axi_awvalid && m_axi_awready && !m_axi_awid[MemIdW-1];

  always_comb begin
    read_hits_write = 1'b0;
    for (int id = 0; id < MissIds; id++) begin
      if (write_busy_q[id] && (write_line_q[id] == m_axi_araddr[PaddrW-1:LineOffsetW])) begin
        read_hits_write = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && !m_axi_rid[MemIdW-1]) begin
        read_busy_q[m_axi_rid[MshrW-1:0]] <= 1'b0;
      end
      if (ar_miss) begin
        read_busy_q[m_axi_arid[MshrW-1:0]] <= 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready && !m_axi_bid[MemIdW-1]) begin
        write_busy_q[m_axi_bid[MshrW-1:0]] <= 1'b0;
      end
      if (aw_miss) begin
        write_busy_q[m_axi_awid[MshrW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_miss) begin
      write_line_q[m_axi_awid[MshrW-1:0]] <= m_axi_awaddr[PaddrW-1:LineOffsetW];
    end
  end

  a_read_id_free :
  assert property (ar_miss |-> !read_busy_q[m_axi_arid[MshrW-1:0]])
  else $error("miss unit: read ID %0d reused while in flight", m_axi_arid);

  a_write_id_free :
  assert property (aw_miss |-> !write_busy_q[m_axi_awid[MshrW-1:0]])
  else $error("miss unit: write ID %0d reused while in flight", m_axi_awid);

  a_read_length :
  assert property (ar_miss |-> (m_axi_arlen == 8'(RowsPerLine - 1)) || (m_axi_arlen == 8'd0))
  else $error("miss unit: read of neither a line nor one beat");

  a_line_aligned :
  assert property ((ar_miss && (m_axi_arlen != 8'd0) |-> (m_axi_araddr[LineOffsetW-1:0] == '0))
                   and (aw_miss && (m_axi_awlen != 8'd0) |-> (m_axi_awaddr[LineOffsetW-1:0] == '0)))
  else $error("miss unit: a line transaction that is not line aligned");

  a_read_after_write :
  assert property (ar_miss |-> !read_hits_write)
  else $error("miss unit: read of a line whose write is outstanding");

  // ERROR REPORTS
  // Each reporter carries one error a cycle, so two slices ending the same kind together would merge.
  a_read_error_one_slice :
  assert property ($onehot0(read_error))
  else $error("miss unit: read errors of two banks in one cycle");

  a_write_error_one_slice :
  assert property ($onehot0(write_error))
  else $error("miss unit: write errors of two banks in one cycle");

  a_read_error_reported :
  assert property ((read_error != '0) |=> read_report_valid_q)
  else $error("miss unit: read error not reported");

  a_write_error_reported :
  assert property ((write_error != '0) |=> write_report_valid_q)
  else $error("miss unit: write error not reported");

  c_read_and_write_error :
  cover property ((read_error & write_error) != '0);

  // CLAIMS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_claim
    a_alloc_free :
    assert property (claim_valid[bank] && claim_alloc[bank] |-> !claim_view[bank][claim_mshr[bank]].valid)
    else $error("miss unit: bank %0d allocated a busy MSHR", bank);

    a_merge_open :
    assert property (claim_valid[bank] && !claim_alloc[bank] && !claim_maint[bank] |->
                     claim_view[bank][claim_mshr[bank]].valid && claim_view[bank][claim_mshr[bank]].open
                     && !claim_view[bank][claim_mshr[bank]].uncached)
    else $error("miss unit: bank %0d merged into an MSHR that is not open", bank);

    a_store_behind_load :
    assert property (claim_valid[bank] && !claim_alloc[bank] && !claim_maint[bank] && claim_write[bank] |->
                     !claim_view[bank][claim_mshr[bank]].loads)
    else $error("miss unit: bank %0d merged a store behind a waiting load", bank);

    a_victim_unlocked :
    assert property (claim_valid[bank] && claim_alloc[bank] && !claim_uncached[bank] |->
                     (claim_victim[bank] inside {StInvalid, StClean, StDirty})
                     && !claim_blocked[bank][claim_way[bank]])
    else $error("miss unit: bank %0d chose a locked, EVICTING or blocked victim", bank);

    // Every merge and waiting load joins while the MSHR is open, so the fill carries them all.
    a_fill_closed :
    assert property (op_take && (op_grant == $bits(
        op_grant
    )'(bank)) && (op_req[bank].op == BopFill) &&
        !op_req[bank].rtag[6] |-> claim_view[bank][op_req[bank].rtag[2+:MshrSelW]].valid &&
        !claim_view[bank][op_req[bank].rtag[2+:MshrSelW]].open)
    else $error("miss unit: bank %0d filled from an MSHR still open", bank);

    a_load_slot_free :
    assert property ((load_claim[bank] & load_valid_q) == '0)
    else $error("miss unit: bank %0d parked a load in a slot already waiting", bank);
  end

  // FORMAL PROPERTIES
  // Each is also an assertion of a proof in dv/formal.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_formal
    for (genvar first = 0; first < MshrsPerBank; first++) begin : g_first
      for (genvar second = first + 1; second < MshrsPerBank; second++) begin : g_second
        a_one_mshr_a_line :
        assert property (!(claim_view[bank][first].valid && claim_view[bank][second].valid
                           && (claim_view[bank][first].tag == claim_view[bank][second].tag)
                           && (claim_view[bank][first].bank_set == claim_view[bank][second].bank_set)))
        else $error("miss unit: bank %0d holds one line in two MSHRs", bank);
      end
    end
  end

endmodule

bind scn_miss scn_miss_checker u_miss_checker (
    .*,
    .load_claim          (u_answers.load_claim),
    .load_valid_q        (u_answers.load_valid_q),
    .answer_valid        (u_answers.answer_valid),
    .answer_take         (u_answers.answer_take),
    .op_grant_valid      (u_ops.op_grant_valid),
    .op_take             (u_ops.op_take),
    .op_grant            (u_ops.op_grant),
    .read_report_valid_q (u_memory.read_report_valid_q),
    .write_report_valid_q(u_memory.write_report_valid_q)
);
