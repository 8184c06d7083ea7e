// Assertions on the memory-port isolator: the memory side across a reset of the tile alone.
module scn_mem_isolator_checker
  import scn_pkg::*;
#(
    parameter int unsigned CountW = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,

    // TILE SIDE
    input logic s_axi_awready,
    input logic s_axi_wlast,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,

    // MEMORY SIDE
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
    input logic                m_axi_bready,
    input logic [  MemIdW-1:0] m_axi_arid,
    input logic [  PaddrW-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic [         3:0] m_axi_arcache,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic                m_axi_rready,

    // INTERNALS
    input logic                isolating,
    input logic [  CountW-1:0] reads_q,
    input logic [  CountW-1:0] writes_q,
    input logic [  CountW-1:0] bursts_q,
    input logic                aw_take,
    input logic                ar_take,
    input logic                w_take,
    input logic                w_valid,
    input logic [AxiStrbW-1:0] w_strb,
    input logic                beat_last,
    input logic                r_done,
    input logic                b_done
);

  localparam logic [CountW-1:0] Full = CountW'(1 << MemIdW);

  // The initial value only holds the checks off until the first memory reset; it is not design state.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!mem_rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking

  // Only the memory port's reset releases a VALID; the tile's reset does not.
  default disable iff (!mem_rst_ni || !armed_q);

  // VALID AND PAYLOAD ACROSS THE TILE RESET
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awcache}
  ))
  else $error("isolator: AW changed before AWREADY");

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("isolator: W changed before WREADY");

  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arcache}
  ))
  else $error("isolator: AR changed before ARREADY");

  // NOTHING NEW WHILE ISOLATING
  // An address seen in a cycle of isolation after the first was held there from before it.
  a_no_new_aw :
  assert property (isolating && $past(
      isolating
  ) && m_axi_awvalid |-> $past(
      m_axi_awvalid && !m_axi_awready
  ))
  else $error("isolator: new AW toward memory while old responses are due");

  a_no_new_ar :
  assert property (isolating && $past(
      isolating
  ) && m_axi_arvalid |-> $past(
      m_axi_arvalid && !m_axi_arready
  ))
  else $error("isolator: new AR toward memory while old responses are due");

  a_tile_closed :
  assert property (isolating |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_rvalid
                   && !s_axi_bvalid)
  else $error("isolator: the tile side was open while isolating");

  a_responses_sink :
  assert property (isolating |-> m_axi_rready && m_axi_bready)
  else $error("isolator: an old response was held back");

  // COMPLETION BEATS
  a_zero_strobes :
  assert property (isolating && w_valid |-> (w_strb == '0))
  else $error("isolator: a completion beat carries strobes");

  a_tile_wlast :
  assert property (w_take && !isolating |-> (s_axi_wlast == beat_last))
  else $error("isolator: the tile's WLAST disagrees with its burst length");

  a_w_after_aw :
  assert property (w_take |-> (bursts_q != '0))
  else $error("isolator: write data with no burst open");

  // COUNTERS NEVER WRAP
  a_reads_bound :
  assert property ((ar_take |-> (reads_q != Full)) and(r_done |-> (reads_q != '0)))
  else $error("isolator: read count wrapped");

  a_writes_bound :
  assert property ((aw_take |-> (writes_q != Full) && (bursts_q != Full)) and (b_done |-> (writes_q != '0)))
  else $error("isolator: write count wrapped");

  a_isolation_ends :
  assert property (rst_ni && !isolating && $past(
      isolating
  ) |-> (reads_q == '0) && (writes_q == '0) && (bursts_q == '0))
  else $error("isolator: the tile side opened with old transactions outstanding");

endmodule

bind scn_mem_isolator scn_mem_isolator_checker #(.CountW(CountW)) u_isolator_checker (.*);
