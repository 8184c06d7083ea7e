// Assertions on the core port's AXI channels: handshakes, burst lengths and response counts.
module scn_core_port_checker
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic [ CoreIdW-1:0] s_axi_awid,
    input logic [  PaddrW-1:0] s_axi_awaddr,
    input logic [         7:0] s_axi_awlen,
    input logic [         2:0] s_axi_awsize,
    input logic [         1:0] s_axi_awburst,
    input logic [AxiUserW-1:0] s_axi_awuser,
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic [AxiDataW-1:0] s_axi_wdata,
    input logic [AxiStrbW-1:0] s_axi_wstrb,
    input logic                s_axi_wlast,
    input logic                s_axi_wvalid,
    input logic                s_axi_wready,
    input logic [ CoreIdW-1:0] s_axi_bid,
    input logic [         1:0] s_axi_bresp,
    input logic                s_axi_bvalid,
    input logic                s_axi_bready,
    input logic [ CoreIdW-1:0] s_axi_arid,
    input logic [  PaddrW-1:0] s_axi_araddr,
    input logic [         7:0] s_axi_arlen,
    input logic [         2:0] s_axi_arsize,
    input logic [         1:0] s_axi_arburst,
    input logic [AxiUserW-1:0] s_axi_aruser,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [ CoreIdW-1:0] s_axi_rid,
    input logic [AxiDataW-1:0] s_axi_rdata,
    input logic [         1:0] s_axi_rresp,
    input logic                s_axi_rlast,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,

    // Queue stamp
    input logic             go,
    input logic             local_op,
    input logic             exclusive,
    input logic             beat_write_q,
    input logic             stamp_carried,
    input logic [TileW-1:0] stamp_tile,
    input logic             inc_read_o,
    input logic [TileW-1:0] inc_read_tile_o,

    // Miss answers on the shared return path
    input logic miss_valid,
    input logic miss_ready,

    // Unlanded accesses
    input logic beat_watch,
    input logic fault,

    // Cover points only
    input logic              issue,
    input logic              beat_bad_q,
    // Only the offset in the row is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PaddrW-1:0] beat_addr_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       2:0] beat_size_q
);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  localparam int unsigned NumIds = 1 << CoreIdW;

  // The simulator's first evaluation happens before any reset, so time zero is not checked.
  logic live;
  assign live = checks_on;
  localparam int unsigned Track = 32;  // read bursts in flight per ID, beyond the port's limit
  localparam int unsigned TrackW = $clog2(Track);
  localparam int unsigned CountW = 16;

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;

  // READY ONLY WHEN RUNNING
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) (!rst_ni || !init_done_i)
      |-> !s_axi_arready && !s_axi_awready && !s_axi_wready);

  // SLAVE OUTPUTS HOLD UNTIL ACCEPTED
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // MASTER INPUTS HOLD UNTIL ACCEPTED
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser}
  ));

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser}
  ));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
      && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  // READ BURSTS PER ID
  logic [       7:0] read_len_q       [NumIds] [Track];
  logic [TrackW-1:0] read_head_q      [NumIds];
  logic [TrackW-1:0] read_tail_q      [NumIds];
  logic [  TrackW:0] read_count_q     [NumIds];
  logic [       7:0] read_beat_q      [NumIds];
  logic              read_expect_last;

  assign read_expect_last = read_beat_q[s_axi_rid] == read_len_q[s_axi_rid][read_head_q[s_axi_rid]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        read_head_q[id]  <= '0;
        read_tail_q[id]  <= '0;
        read_count_q[id] <= '0;
        read_beat_q[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        logic push;
        logic pop;
        push = ar_fire && (s_axi_arid == CoreIdW'(id));
        pop  = r_fire && (s_axi_rid == CoreIdW'(id)) && s_axi_rlast;
        if (push) begin
          read_len_q[id][read_tail_q[id]] <= s_axi_arlen;
          read_tail_q[id] <= read_tail_q[id] + TrackW'(1);
        end
        if (pop) begin
          read_head_q[id] <= read_head_q[id] + TrackW'(1);
        end
        if (r_fire && (s_axi_rid == CoreIdW'(id))) begin
          read_beat_q[id] <= s_axi_rlast ? 8'd0 : read_beat_q[id] + 8'd1;
        end
        read_count_q[id] <= read_count_q[id] + (TrackW + 1)'(push) - (TrackW + 1)'(pop);
      end
    end
  end

  a_r_has_burst :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_rvalid |-> read_count_q[s_axi_rid] != '0);

  a_rlast_at_burst_end :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_rvalid |-> s_axi_rlast == read_expect_last);

  a_read_track_room :
  assert property (@(posedge clk_i) disable iff (!live)
      ar_fire |-> read_count_q[s_axi_arid] != (TrackW + 1)'(Track));

  // WRITE BURSTS
  // A BRESP needs an address handshake of its ID and a completed data burst not yet answered.
  logic [CountW-1:0] write_open_q[NumIds];
  logic [CountW-1:0] data_done_q;
  logic [CountW-1:0] answered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_done_q <= '0;
      answered_q  <= '0;
      for (int id = 0; id < NumIds; id++) begin
        write_open_q[id] <= '0;
      end
    end else begin
      data_done_q <= data_done_q + CountW'(w_fire && s_axi_wlast);
      answered_q  <= answered_q + CountW'(b_fire);
      for (int id = 0; id < NumIds; id++) begin
        write_open_q[id] <= write_open_q[id] + CountW'(aw_fire && (s_axi_awid == CoreIdW'(id)))
            - CountW'(b_fire && (s_axi_bid == CoreIdW'(id)));
      end
    end
  end

  a_b_has_burst :
  assert property (@(posedge clk_i) disable iff (!live)
      s_axi_bvalid |-> write_open_q[s_axi_bid] != '0);

  a_b_after_data :
  assert property (@(posedge clk_i) disable iff (!live) s_axi_bvalid |-> data_done_q != answered_q);

  // QUEUE STAMP
  // A dequeue leaves with the table answer for its own response tile, read in the cycle before
  a_stamp_fresh :
  assert property (@(posedge clk_i) disable iff (!live)
      go && local_op && !exclusive && beat_write_q && stamp_carried
      |-> $past(
      inc_read_o
  ) && ($past(
      inc_read_tile_o
  ) == stamp_tile));

  // MISS ANSWER WAIT
  // A miss answer is refused in at most four cycles in a row, the bound of the shared return path
  localparam int unsigned MissWaitBound = 4;

  a_miss_answer_wait :
  assert property (@(posedge clk_i) disable iff (!live)
      (miss_valid && !miss_ready) [* MissWaitBound] |=> miss_ready);

  // UNLANDED ACCESSES
  // A scratchpad access that issues without a fault or a failed exclusive goes to its bank, where it
  // is counted until answered.
  a_watched_access_to_bank :
  assert property (@(posedge clk_i) disable iff (!live)
      issue && beat_watch && !fault && !exclusive |-> local_op);

  // COVER POINTS
  // Burst types, length classes and sizes at the address handshake
  c_read_fixed :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd0));
  c_read_incr :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd1));
  c_read_wrap :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd2));
  c_read_incr_single :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd1) && (s_axi_arlen == 8'd0));
  c_read_incr_short :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd1) && (s_axi_arlen inside {[8'd1 : 8'd15]}));
  c_read_incr_long :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd1) && (s_axi_arlen inside {[8'd16 : 8'd254]}));
  c_read_incr_longest :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd1) && (s_axi_arlen == 8'd255));
  c_read_wrap_2 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd2) && (s_axi_arlen == 8'd1));
  c_read_wrap_4 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd2) && (s_axi_arlen == 8'd3));
  c_read_wrap_8 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd2) && (s_axi_arlen == 8'd7));
  c_read_wrap_16 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arburst == 2'd2) && (s_axi_arlen == 8'd15));
  c_read_size_0 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize == 3'd0));
  c_read_size_1 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize == 3'd1));
  c_read_size_2 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize == 3'd2));
  c_read_size_3 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize == 3'd3));
  c_read_size_4 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize == 3'd4));
  c_read_size_5 :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize == 3'd5));
  c_read_size_over :
  cover property (@(posedge clk_i) disable iff (!live) ar_fire && (s_axi_arsize > 3'd5));
  c_write_fixed :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd0));
  c_write_incr :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd1));
  c_write_wrap :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd2));
  c_write_incr_single :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd1) && (s_axi_awlen == 8'd0));
  c_write_incr_short :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd1) && (s_axi_awlen inside {[8'd1 : 8'd15]}));
  c_write_incr_long :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd1) && (s_axi_awlen inside {[8'd16 : 8'd254]}));
  c_write_incr_longest :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd1) && (s_axi_awlen == 8'd255));
  c_write_wrap_2 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd2) && (s_axi_awlen == 8'd1));
  c_write_wrap_4 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd2) && (s_axi_awlen == 8'd3));
  c_write_wrap_8 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd2) && (s_axi_awlen == 8'd7));
  c_write_wrap_16 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awburst == 2'd2) && (s_axi_awlen == 8'd15));
  c_write_size_0 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize == 3'd0));
  c_write_size_1 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize == 3'd1));
  c_write_size_2 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize == 3'd2));
  c_write_size_3 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize == 3'd3));
  c_write_size_4 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize == 3'd4));
  c_write_size_5 :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize == 3'd5));
  c_write_size_over :
  cover property (@(posedge clk_i) disable iff (!live) aw_fire && (s_axi_awsize > 3'd5));

  c_write_zero_strobe :
  cover property (@(posedge clk_i) disable iff (!live) w_fire && (s_axi_wstrb == '0));

  // Narrow beats at every aligned position of every size below the bus width, since reset
  localparam int unsigned NarrowSizes = 5;
  localparam int unsigned Lanes = AxiStrbW;

  logic [NarrowSizes-1:0][Lanes-1:0] read_lanes_q;
  logic [NarrowSizes-1:0][Lanes-1:0] write_lanes_q;
  logic [NarrowSizes-1:0][Lanes-1:0] all_lanes;
  logic [NarrowSizes-1:0][Lanes-1:0] beat_position;

  always_comb begin
    for (int size = 0; size < NarrowSizes; size++) begin
      all_lanes[size] = Lanes'((64'd1 << (Lanes >> size)) - 64'd1);
      beat_position[size] = '0;
      if (issue && !beat_bad_q && (beat_size_q == 3'(size))) begin
        beat_position[size][beat_addr_q[$clog2(Lanes)-1:0]>>size] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_lanes_q  <= '0;
      write_lanes_q <= '0;
    end else if (beat_write_q) begin
      write_lanes_q <= write_lanes_q | beat_position;
    end else begin
      read_lanes_q <= read_lanes_q | beat_position;
    end
  end

  c_read_narrow_lanes :
  cover property (@(posedge clk_i) disable iff (!live) read_lanes_q == all_lanes);
  c_write_narrow_lanes :
  cover property (@(posedge clk_i) disable iff (!live) write_lanes_q == all_lanes);

endmodule

bind scn_core_port scn_core_port_checker u_core_port_checker (.*);
