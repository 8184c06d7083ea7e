// Reply class of the home input: PROBE_ACK and UNBLOCK checked, staged and matched to their entry.
module scn_home_in_reply
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic         [TileW-1:0] tile_id_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the caching-tile table is read here.
    input home_config_t             config_i,
    /* verilator lint_on UNUSEDSIGNAL */

    scn_flit_if.sink          reply_in,
    scn_home_answer_if.source answers,

    // ROW WRITES
    output logic                 row_valid_o,
    output row_addr_t            row_addr_o,
    output logic      [RowW-1:0] row_data_o,
    input  logic                 row_ready_i,

    // ERROR REPORTS
    output logic             flit_report_o,        // malformed or poisoned reply
    output home_err_report_t flit_report_data_o,
    input  logic             flit_free_i,
    output logic             stale_report_o,
    output home_err_report_t stale_report_data_o,
    input  logic             stale_free_i
);

  localparam logic [PacketLenW-1:0] LineLength = PacketLenW'(LineBytes - 1);

  typedef enum logic [1:0] {
    ModeHead,        // next flit starts a packet
    ModeDrain,       // dropped and reported, rest discarded
    ModeDrainCount,  // broken flit count, reported at the tail
    ModeStage        // dirty PROBE_ACK data into the staging rows
  } mode_e;

  // HEAD DECODE
  // A reply uses only some of the header's fields.
  /* verilator lint_off UNUSEDSIGNAL */
  coh_header_t                header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       head_probe_ack;
  logic                       head_unblock;
  logic                       head_dirty;
  logic                       head_malformed;
  logic                       head_good;
  logic                       head_report;
  home_err_e                  head_class;
  mode_e                      head_mode;
  logic                       head_known;
  logic        [CtIndexW-1:0] head_index;

  assign header = coh_header_t'(reply_in.flit.data);

  always_comb begin
    head_probe_ack = (header.opcode == OpCohReply) && (header.sub_op == SubProbeAck);
    head_unblock = (header.opcode == OpCohReply) && (header.sub_op == SubUnblock);
    head_dirty = head_probe_ack && header.dirty;
    head_malformed = !(head_probe_ack || head_unblock) || (header.dest_tile != tile_id_i)
        || header.target[TileBit] || (header.target[LineOffsetW-1:0] != '0)
        || (header.length != (head_dirty ? LineLength : '0));

    head_known = 1'b0;
    head_index = '0;
    for (int unsigned entry = 0; entry < CachingTiles; entry++) begin
      if (config_i.tile_valid[entry] && (config_i.tile_number[entry] == header.source_tile)) begin
        head_known = 1'b1;
        head_index = CtIndexW'(entry);
      end
    end
  end

  always_comb begin
    head_good   = 1'b0;
    head_report = 1'b0;
    head_class  = HomeErrMalformed;
    head_mode   = ModeHead;
    if (head_malformed) begin
      head_report = 1'b1;
      head_mode   = reply_in.flit.tail ? ModeHead : ModeDrain;
    end else if (reply_in.flit.poison) begin
      head_report = 1'b1;
      head_class  = HomeErrPoison;
      head_mode   = reply_in.flit.tail ? ModeHead : ModeDrain;
    end else if (head_dirty == reply_in.flit.tail) begin
      head_report = head_dirty;
      head_mode   = head_dirty ? ModeHead : ModeDrainCount;
    end else begin
      head_good = 1'b1;
      head_mode = head_dirty ? ModeStage : ModeHead;
    end
  end

  // ANSWER REGISTER
  home_answer_t              answer_q;
  logic         [PaddrW-1:0] target_q;  // as received, for the log
  logic                      answer_valid_q;  // complete, presented in this cycle
  logic                      answer_wait_q;  // data flits still to come
  logic                      present;
  logic                      answer_free;
  logic                      answer_load;
  logic                      answer_drop;

  assign present = answer_valid_q && stale_free_i;
  assign answer_free = !(answer_valid_q || answer_wait_q) || present;

  assign answers.valid = present;
  assign answers.answer = answer_q;

  assign stale_report_o = present && answers.stale;
  assign stale_report_data_o = '{
          cls: HomeErrStaleReply,
          addr: target_q,
          tile: answer_q.source_tile,
          domain: answer_q.domain
      };

  // STAGED ROWS
  // Written under the entry's bytes once the answer is matched, so bytes of a WRITE already in the
  // entry win.
  logic [RowsPerLine-1:0][RowW-1:0] stage_q;
  logic [RowsPerLine-1:0]           stage_pending_q;
  logic [     EntryW-1:0]           stage_entry_q;
  logic                             stage_row;
  logic                             stage_leave;
  logic [RowsPerLine-1:0]           stage_free;

  assign stage_row   = !stage_pending_q[0];
  assign stage_leave = (stage_pending_q != '0) && row_ready_i;

  for (genvar row = 0; row < RowsPerLine; row++) begin : g_stage_free
    assign stage_free[row] = !stage_pending_q[row] || (stage_leave && (stage_row == row[0]));
  end

  assign row_valid_o      = stage_pending_q != '0;
  assign row_addr_o.pool  = PoolEntry;
  assign row_addr_o.index = RowIndexW'({stage_entry_q, stage_row});
  assign row_data_o       = stage_q[stage_row];

  // FLIT STEP
  mode_e mode_q;
  logic count_q;  // data flits taken, 0 or 1 while staging
  logic poisoned_q;
  logic head_step;
  logic data_poison;
  logic flit_ready;
  logic flit_report;
  home_err_e flit_class;
  logic accept;

  assign head_step   = mode_q == ModeHead;
  assign data_poison = poisoned_q || reply_in.flit.poison;

  always_comb begin
    flit_report = 1'b0;
    flit_class  = HomeErrMalformed;
    unique case (mode_q)
      // A head waits for a free report slot whether or not it reports, which keeps the header
      // decode off the ready.
      ModeHead: begin
        flit_report = reply_in.flit.head ? head_report : 1'b1;
        flit_class  = reply_in.flit.head ? head_class : HomeErrMalformed;
        flit_ready  = answer_free && flit_free_i;
      end
      ModeDrain: begin
        flit_ready = 1'b1;
      end
      ModeDrainCount: begin
        flit_report = reply_in.flit.tail;
        flit_class  = data_poison ? HomeErrPoison : HomeErrMalformed;
        flit_ready  = !flit_report || flit_free_i;
      end
      default: begin
        flit_report = reply_in.flit.tail && (data_poison || !count_q);
        flit_class  = data_poison ? HomeErrPoison : HomeErrMalformed;
        flit_ready  = stage_free[count_q] && (!flit_report || flit_free_i);
      end
    endcase
  end

  assign reply_in.ready = flit_ready;
  assign accept = reply_in.valid && flit_ready;
  assign answer_load = accept && head_step && reply_in.flit.head && head_good;
  assign answer_drop = accept && (mode_q == ModeStage)
      && (count_q ? (!reply_in.flit.tail || data_poison) : reply_in.flit.tail);

  assign flit_report_o = accept && flit_report;
  assign flit_report_data_o.cls = flit_class;

  // Fields of the packet's first flit, for a report at its tail
  logic [ PaddrW-1:0] packet_target_q;
  logic [  TileW-1:0] packet_tile_q;
  logic [DomainW-1:0] packet_domain_q;

  always_ff @(posedge clk_i) begin
    if (accept && head_step) begin
      packet_target_q <= header.target;
      packet_tile_q   <= header.source_tile;
      packet_domain_q <= header.domain;
    end
  end

  assign flit_report_data_o.addr   = head_step ? header.target : packet_target_q;
  assign flit_report_data_o.tile   = head_step ? header.source_tile : packet_tile_q;
  assign flit_report_data_o.domain = head_step ? header.domain : packet_domain_q;

  // ANSWER STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_wait_q  <= 1'b0;
    end else begin
      if (answer_load) begin
        answer_valid_q <= !head_dirty;
        answer_wait_q  <= head_dirty;
      end else if (present || answer_drop) begin
        answer_valid_q <= 1'b0;
        answer_wait_q  <= 1'b0;
      end else if (accept && (mode_q == ModeStage) && reply_in.flit.tail) begin
        answer_valid_q <= 1'b1;
        answer_wait_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_load) begin
      answer_q <= '{
          unblock: head_unblock,
          home_tag: header.home_tag,
          home_gen: header.home_gen,
          home_inc: header.home_inc,
          source_tile: header.source_tile,
          tile_known: head_known,
          tile_index: head_index,
          line: header.target[PaddrW-2:LineOffsetW],
          incarnation: header.incarnation,
          kept: header.kept,
          dirty: head_dirty,
          word_poison: header.word_poison,
          domain: header.domain
      };
      target_q <= header.target;
    end
  end

  // PACKET STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q     <= ModeHead;
      count_q    <= 1'b0;
      poisoned_q <= 1'b0;
    end else if (accept) begin
      if (reply_in.flit.tail) begin
        mode_q     <= ModeHead;
        count_q    <= 1'b0;
        poisoned_q <= 1'b0;
      end else if (head_step) begin
        mode_q     <= reply_in.flit.head ? head_mode : ModeDrain;
        count_q    <= 1'b0;
        poisoned_q <= 1'b0;
      end else begin
        count_q    <= 1'b1;
        poisoned_q <= data_poison;
        if ((mode_q == ModeStage) && count_q) begin
          mode_q <= ModeDrainCount;
        end
      end
    end
  end

  // STAGED ROW STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_pending_q <= '0;
      stage_entry_q   <= '0;
    end else begin
      if (stage_leave) begin
        stage_pending_q[stage_row] <= 1'b0;
      end
      if (present && answers.take_data && answer_q.dirty && !answers.stale) begin
        stage_pending_q <= '1;
        stage_entry_q   <= answer_q.home_tag;
      end
    end
  end

  // ROWS DONE
  logic              rows_done_q;
  logic [EntryW-1:0] rows_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rows_done_q  <= 1'b0;
      rows_entry_q <= '0;
    end else begin
      rows_done_q  <= stage_leave && stage_row;
      rows_entry_q <= stage_entry_q;
    end
  end

  assign answers.rows_done  = rows_done_q;
  assign answers.rows_entry = rows_entry_q;

  always_ff @(posedge clk_i) begin
    if (accept && (mode_q == ModeStage)) begin
      stage_q[count_q] <= reply_in.flit.data;
    end
  end

endmodule
