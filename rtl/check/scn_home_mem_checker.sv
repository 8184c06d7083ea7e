// Assertions on the home's memory unit: the line rule, IDs, held offers and its queues.
module scn_home_mem_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Ids = 32,
    parameter int unsigned CountW = $clog2(Ids + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // MEMORY PORT
    input logic [  MemIdW-1:0] m_axi_awid,
    input logic [  PaddrW-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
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
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [  MemIdW-1:0] m_axi_rid,
    input logic                m_axi_rlast,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,

    // ROW PORTS
    input logic rows_write_valid,
    input logic rows_write_ready,
    input logic rows_read_rvalid,

    // INTERNALS
    input logic [   Ids-1:0] read_busy_q,
    input logic [   Ids-1:0] write_busy_q,
    input logic              issue_read,
    input logic              issue_write,
    input logic [MemIdW-1:0] read_id,
    input logic [MemIdW-1:0] write_id,
    input logic              reads_done_pop,
    input logic [MemIdW-1:0] reads_done_id,
    input logic              writes_done_pop,
    input logic [MemIdW-1:0] writes_done_id,
    input logic              write_stage_valid_q,
    input logic              write_stage_row_q,
    input logic [CountW-1:0] order_count,
    input logic [CountW-1:0] reads_done_count,
    input logic [CountW-1:0] writes_done_count
);

  localparam int unsigned BeatsW = 4;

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

  logic ar_take;
  logic aw_take;
  logic r_done;
  logic b_done;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign r_done  = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign b_done  = m_axi_bvalid && m_axi_bready;

  // ACCESSES OUTSTANDING AT THE PORT
  // From the address handshake to the last read beat or the write response, kept here by ID.
  logic [Ids-1:0]             read_open_q;
  logic [Ids-1:0]             write_open_q;
  logic [Ids-1:0][ LineW-1:0] read_first_q;
  logic [Ids-1:0][BeatsW-1:0] read_beats_q;
  logic [Ids-1:0][ LineW-1:0] write_first_q;
  logic [Ids-1:0][BeatsW-1:0] write_beats_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_open_q  <= '0;
      write_open_q <= '0;
    end else begin
      if (r_done) begin
        read_open_q[m_axi_rid] <= 1'b0;
      end
      if (ar_take) begin
        read_open_q[m_axi_arid]  <= 1'b1;
        read_first_q[m_axi_arid] <= m_axi_araddr[PaddrW-2:LineOffsetW];
        read_beats_q[m_axi_arid] <= BeatsW'(m_axi_arlen) + 1'b1;
      end
      if (b_done) begin
        write_open_q[m_axi_bid] <= 1'b0;
      end
      if (aw_take) begin
        write_open_q[m_axi_awid]  <= 1'b1;
        write_first_q[m_axi_awid] <= m_axi_awaddr[PaddrW-2:LineOffsetW];
        write_beats_q[m_axi_awid] <= BeatsW'(m_axi_awlen) + 1'b1;
      end
    end
  end

  // Lines [first, first + beats / 2) of two accesses meet
  function automatic logic meet(logic [LineW-1:0] a_first, logic [BeatsW-1:0] a_beats,
                                logic [LineW-1:0] b_first, logic [BeatsW-1:0] b_beats);
    logic [LineW:0] a_end;
    logic [LineW:0] b_end;
    a_end = {1'b0, a_first} + (LineW + 1)'(a_beats >> 1);
    b_end = {1'b0, b_first} + (LineW + 1)'(b_beats >> 1);
    return ({1'b0, a_first} < b_end) && ({1'b0, b_first} < a_end);
  endfunction

  logic ar_meets;
  logic aw_meets;

  always_comb begin
    ar_meets = 1'b0;
    aw_meets = 1'b0;
    for (int unsigned id = 0; id < Ids; id++) begin
      if (read_open_q[id] && meet(
              read_first_q[id],
              read_beats_q[id],
              m_axi_araddr[PaddrW-2:LineOffsetW],
              BeatsW'(m_axi_arlen) + 1'b1
          )) begin
        ar_meets = 1'b1;
      end
      if (write_open_q[id] && meet(
              write_first_q[id],
              write_beats_q[id],
              m_axi_araddr[PaddrW-2:LineOffsetW],
              BeatsW'(m_axi_arlen) + 1'b1
          )) begin
        ar_meets = 1'b1;
      end
      if (read_open_q[id] && meet(
              read_first_q[id],
              read_beats_q[id],
              m_axi_awaddr[PaddrW-2:LineOffsetW],
              BeatsW'(m_axi_awlen) + 1'b1
          )) begin
        aw_meets = 1'b1;
      end
      if (write_open_q[id] && meet(
              write_first_q[id],
              write_beats_q[id],
              m_axi_awaddr[PaddrW-2:LineOffsetW],
              BeatsW'(m_axi_awlen) + 1'b1
          )) begin
        aw_meets = 1'b1;
      end
    end
  end

  // LINE RULE
  a_read_line_free :
  assert property (ar_take |-> !ar_meets)
  else $error("home mem: a read touches a line that an outstanding access touches");

  a_write_line_free :
  assert property (aw_take |-> !aw_meets)
  else $error("home mem: a write touches a line that an outstanding access touches");

  a_same_cycle_lines :
  assert property (ar_take && aw_take |-> !meet(
      m_axi_araddr[PaddrW-2:LineOffsetW],
      BeatsW'(m_axi_arlen) + 1'b1,
      m_axi_awaddr[PaddrW-2:LineOffsetW],
      BeatsW'(m_axi_awlen) + 1'b1
  ))
  else $error("home mem: a read and a write of one line leave in one cycle");

  // IDS
  a_read_id_unique :
  assert property (ar_take |-> !read_open_q[m_axi_arid])
  else $error("home mem: two reads in flight with one ID");

  a_write_id_unique :
  assert property (aw_take |-> !write_open_q[m_axi_awid])
  else $error("home mem: two writes in flight with one ID");

  a_read_id_taken_free :
  assert property (issue_read |-> !read_busy_q[read_id])
  else $error("home mem: a busy read ID taken");

  a_write_id_taken_free :
  assert property (issue_write |-> !write_busy_q[write_id])
  else $error("home mem: a busy write ID taken");

  a_read_id_freed_busy :
  assert property (reads_done_pop |-> read_busy_q[reads_done_id])
  else $error("home mem: a free read ID completed");

  a_write_id_freed_busy :
  assert property (writes_done_pop |-> write_busy_q[writes_done_id])
  else $error("home mem: a free write ID completed");

  // QUEUE BOUNDS
  a_queue_bounds :
  assert property ((order_count <= CountW'(Ids)) && (reads_done_count <= CountW'(Ids))
      && (writes_done_count <= CountW'(Ids)))
  else $error("home mem: a queue holds more than one entry per ID");

  // RESPONSES AND ROWS
  a_responses_taken :
  assert property (m_axi_rready && m_axi_bready)
  else $error("home mem: RREADY or BREADY low out of reset");

  a_row_write_taken :
  assert property (rows_write_valid |-> rows_write_ready)
  else $error("home mem: a read beat's row write had to wait");

  a_row_data_back :
  assert property (write_stage_valid_q && write_stage_row_q |-> rows_read_rvalid)
  else $error("home mem: write data missing from the rows");

  // HELD OFFERS
  // Compared by hand, as Verilator's $stable misjudges wide packed values.
  logic                ar_waiting_q;
  logic                aw_waiting_q;
  logic                w_waiting_q;
  logic [  MemIdW-1:0] ar_id_q;
  logic [  PaddrW-1:0] ar_addr_q;
  logic [         7:0] ar_len_q;
  logic [  MemIdW-1:0] aw_id_q;
  logic [  PaddrW-1:0] aw_addr_q;
  logic [         7:0] aw_len_q;
  logic [AxiDataW-1:0] w_data_q;
  logic [AxiStrbW-1:0] w_strb_q;
  logic                w_last_q;

  always_ff @(posedge clk_i) begin
    ar_waiting_q <= rst_ni && m_axi_arvalid && !m_axi_arready;
    aw_waiting_q <= rst_ni && m_axi_awvalid && !m_axi_awready;
    w_waiting_q  <= rst_ni && m_axi_wvalid && !m_axi_wready;
    ar_id_q      <= m_axi_arid;
    ar_addr_q    <= m_axi_araddr;
    ar_len_q     <= m_axi_arlen;
    aw_id_q      <= m_axi_awid;
    aw_addr_q    <= m_axi_awaddr;
    aw_len_q     <= m_axi_awlen;
    w_data_q     <= m_axi_wdata;
    w_strb_q     <= m_axi_wstrb;
    w_last_q     <= m_axi_wlast;
  end

  a_ar_held :
  assert property (ar_waiting_q |-> m_axi_arvalid && (m_axi_arid == ar_id_q) && (m_axi_araddr == ar_addr_q)
      && (m_axi_arlen == ar_len_q))
  else $error("home mem: AR changed before ARREADY");

  a_aw_held :
  assert property (aw_waiting_q |-> m_axi_awvalid && (m_axi_awid == aw_id_q) && (m_axi_awaddr == aw_addr_q)
      && (m_axi_awlen == aw_len_q))
  else $error("home mem: AW changed before AWREADY");

  a_w_held :
  assert property (w_waiting_q |-> m_axi_wvalid && (m_axi_wdata == w_data_q) && (m_axi_wstrb == w_strb_q)
      && (m_axi_wlast == w_last_q))
  else $error("home mem: W changed before WREADY");

  // COVER
  c_line_wait :
  cover property (issue_read && issue_write);

endmodule

bind scn_home_mem scn_home_mem_checker #(
    .Ids(Ids)
) u_home_mem_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .rows_write_valid   (rows_write.valid),
    .rows_write_ready   (rows_write.ready),
    .rows_read_rvalid   (rows_read.rvalid),
    .read_busy_q        (read_busy_q),
    .write_busy_q       (write_busy_q),
    .issue_read         (issue_read),
    .issue_write        (issue_write),
    .read_id            (read_id),
    .write_id           (write_id),
    .reads_done_pop     (reads_done_pop),
    .reads_done_id      (reads_done_id),
    .writes_done_pop    (writes_done_pop),
    .writes_done_id     (writes_done_id),
    .write_stage_valid_q(u_write.stage_valid_q),
    .write_stage_row_q  (u_write.stage_row_q),
    .order_count        (order_count),
    .reads_done_count   (reads_done_count),
    .writes_done_count  (writes_done_count)
);
