// Probe, DRAM and reply offers of the transaction entries: lowest entry first, held until taken.
module scn_home_tbe_issue
  import scn_pkg::*;
  import scn_home_pkg::*;
  import scn_home_dir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // What each entry asks for
    input logic [HomeEntries-1:0] probe_wanted,
    input logic [HomeEntries-1:0] single_write,  // one-line DRAM write
    input logic [HomeEntries-1:0] single_read,   // a Get's DRAM read
    input logic [HomeEntries-1:0] packet_burst,  // a READ run or a WRITE burst, at its first entry
    input logic [HomeEntries-1:0] reply_wanted,

    // Entry fields
    input entry_request_t                                       request_q         [HomeEntries],
    input logic           [       CohGenW-1:0]                  gen_q             [HomeEntries],
    input logic           [         LineW-1:0]                  line_q            [HomeEntries],
    input logic           [         LineW-1:0]                  victim_q          [HomeEntries],
    input logic           [   HomeEntries-1:0]                  victim_valid_q,
    input logic                                                 probe_invalidate_q[HomeEntries],
    input logic           [  CachingTiles-1:0]                  probe_mask_q      [HomeEntries],
    input logic           [   HomeEntries-1:0]                  is_get,
    input logic           [   HomeEntries-1:0]                  is_putm,
    input logic           [   HomeEntries-1:0]                  is_write,
    input logic           [   HomeEntries-1:0]                  dirty_q,
    input logic           [   HomeEntries-1:0]                  needs_read,
    input logic           [   HomeEntries-1:0][HomeEntries-1:0] member,
    input logic           [LinesPerPacket-1:0][     EntryW-1:0] packet_entries_q  [HomeEntries],
    input logic           [   PacketLineW-1:0]                  packet_last_q     [HomeEntries],
    input logic           [   PacketLineW-1:0]                  packet_line_q     [HomeEntries],
    input logic           [  WordsPerLine-1:0]                  covered_q         [HomeEntries],
    input logic           [  WordsPerLine-1:0]                  poison_q          [HomeEntries],
    input logic           [         TileW-1:0]                  answer_tile_q     [HomeEntries],
    input grant_e                                               grant_q           [HomeEntries],
    input logic           [   HomeEntries-1:0]                  refused_q,
    input logic           [   HomeEntries-1:0]                  read_error_q,
    input logic           [   HomeEntries-1:0]                  write_error_q,
    input logic           [   HomeEntries-1:0]                  data_poisoned_q,
    input logic           [   HomeEntries-1:0]                  any_bad,
    input logic           [   HomeEntries-1:0]                  any_write_error,

    scn_home_probe_if.source probe,
    scn_home_dram_if.source  dram,
    scn_home_reply_if.source reply,

    output logic [     EntryW-1:0] probe_entry,
    output logic                   probe_take,
    output logic [     EntryW-1:0] dram_head,     // entry of the burst's first line
    output logic                   dram_write,
    output logic [HomeEntries-1:0] dram_issue,    // entries of the burst taken
    output logic                   dram_take,
    output logic [     EntryW-1:0] reply_entry,
    output logic                   reply_grants,  // a DATA that is not a failure
    output logic                   reply_take
);

  logic           [HomeEntries-1:0] dram_wanted;
  dram_request_t                    dram_request;
  reply_request_t                   reply_request;
  logic           [     EntryW-1:0] dram_entry;

  assign dram_wanted = single_write | single_read | packet_burst;

  // PROBES


  // An offer that waits keeps its entry until it is taken.
  logic              probe_held_q;
  logic [EntryW-1:0] probe_held_entry_q;

  assign probe_entry = probe_held_q ? probe_held_entry_q : lowest_entry(probe_wanted);
  assign probe.valid = probe_wanted != '0;
  assign probe.request.entry = probe_entry;
  assign probe.request.gen = gen_q[probe_entry];
  assign probe.request.line        = victim_valid_q[probe_entry] ? victim_q[probe_entry]
                                                                 : line_q[probe_entry];
  assign probe.request.invalidate = probe_invalidate_q[probe_entry];
  assign probe.request.mask = probe_mask_q[probe_entry];
  assign probe_take = probe.valid && probe.ready;

  // DRAM ACCESSES
  logic [LinesPerPacket-1:0] run_need;
  logic [   PacketLineW-1:0] run_first;
  logic [   PacketLineW-1:0] run_last;


  logic                      dram_held_q;
  logic [        EntryW-1:0] dram_held_entry_q;

  assign dram_entry = dram_held_q ? dram_held_entry_q : lowest_entry(dram_wanted);

  // First run of lines that wait for a read
  always_comb begin
    logic in_run;
    for (int unsigned index = 0; index < LinesPerPacket; index++) begin
      run_need[index] = (PacketLineW'(index) <= packet_last_q[dram_entry])
          && needs_read[packet_entries_q[dram_entry][index]];
    end
    run_first = '0;
    for (int index = LinesPerPacket - 1; index >= 0; index--) begin
      if (run_need[index]) begin
        run_first = PacketLineW'(index);
      end
    end
    run_last = '0;
    in_run   = 1'b1;
    for (int unsigned index = 1; index < LinesPerPacket; index++) begin
      if ((PacketLineW'(index) > run_first) && in_run && run_need[index]) begin
        run_last = PacketLineW'(index) - run_first;
      end else if (PacketLineW'(index) > run_first) begin
        in_run = 1'b0;
      end
    end
  end

  always_comb begin
    dram_request            = '0;
    dram_request.tile       = request_q[dram_entry].source_tile;
    dram_request.first_line = line_q[dram_entry];
    dram_request.entries[0] = dram_entry;
    dram_issue              = '0;
    if (single_write[dram_entry]) begin
      dram_request.write = 1'b1;
      if (is_putm[dram_entry]) begin
        dram_request.word_poison[0] = request_q[dram_entry].word_poison;
      end else begin
        dram_request.tile           = answer_tile_q[dram_entry];
        dram_request.word_poison[0] = poison_q[dram_entry];
        if (victim_valid_q[dram_entry]) begin
          dram_request.first_line = victim_q[dram_entry];
        end
      end
      dram_issue[dram_entry] = 1'b1;
    end else if (single_read[dram_entry]) begin
      // The victim's dirty data may still sit in the rows, so the line's beats replace it.
      dram_request.over      = 1'b1;
      dram_issue[dram_entry] = 1'b1;
    end else if (is_write[dram_entry]) begin
      dram_request.write     = 1'b1;
      dram_request.last_line = packet_last_q[dram_entry];
      dram_request.entries   = packet_entries_q[dram_entry];
      for (int unsigned index = 0; index < LinesPerPacket; index++) begin
        if (dirty_q[packet_entries_q[dram_entry][index]]) begin
          dram_request.word_poison[index] = poison_q[packet_entries_q[dram_entry][index]]
              & ~covered_q[packet_entries_q[dram_entry][index]];
        end
      end
      dram_issue = member[dram_entry];
    end else begin
      dram_request.first_line = line_q[dram_entry] + LineW'(run_first);
      dram_request.last_line  = run_last;
      for (int unsigned index = 0; index < LinesPerPacket; index++) begin
        dram_request.entries[index] = packet_entries_q[dram_entry][PacketLineW'(index)+run_first];
      end
      for (int unsigned entry = 0; entry < HomeEntries; entry++) begin
        dram_issue[entry] = member[dram_entry][entry] && (packet_line_q[entry] >= run_first)
            && ((packet_line_q[entry] - run_first) <= run_last);
      end
    end
  end

  assign dram_head    = dram_request.entries[0];
  assign dram_write   = dram_request.write;
  assign dram.valid   = dram_wanted != '0;
  assign dram.request = dram_request;
  assign dram_take    = dram.valid && dram.ready;

  // REPLIES


  logic              reply_held_q;
  logic [EntryW-1:0] reply_held_entry_q;

  assign reply_entry = reply_held_q ? reply_held_entry_q : lowest_entry(reply_wanted);

  entry_request_t reply_head;

  assign reply_head = request_q[reply_entry];

  always_comb begin
    logic failure;
    unique case (reply_head.kind)
      KindPutm:  failure = write_error_q[reply_entry];
      KindRead:  failure = any_bad[reply_entry];
      KindWrite: failure = data_poisoned_q[reply_entry] || any_write_error[reply_entry];
      default:   failure = 1'b0;
    endcase
    // A WRITE line's bad word that the packet covers only in part
    failure = failure || (is_write[reply_entry] && any_bad[reply_entry]) || refused_q[reply_entry];
    reply_request = '0;
    reply_request.failure = failure;
    reply_request.error = failure || (is_get[reply_entry] && read_error_q[reply_entry]);
    reply_request.dest_tile = reply_head.source_tile;
    reply_request.target = reply_head.target;
    reply_request.length = reply_head.length;
    reply_request.domain = reply_head.domain;
    reply_request.ack_addr = reply_head.ack_addr;
    reply_request.return_addr = reply_head.return_addr;
    reply_request.core_tag = reply_head.core_tag;
    reply_request.core = reply_head.core;
    reply_request.incarnation = reply_head.incarnation;
    reply_request.req_tag = reply_head.req_tag;
    reply_request.req_gen = reply_head.req_gen;
    reply_request.home_tag = reply_entry;
    reply_request.home_gen = gen_q[reply_entry];
    reply_request.pool = PoolEntry;
    reply_request.entries = packet_entries_q[reply_entry];
    unique case (reply_head.kind)
      KindGets, KindGetm: begin
        reply_request.kind = ReplyData;
        if (!failure) begin
          reply_request.grant       = grant_q[reply_entry];
          reply_request.word_poison = poison_q[reply_entry];
          reply_request.rows        = 4'(RowsPerLine);
        end
      end
      KindPutm: reply_request.kind = ReplyPutAck;
      KindRead: reply_request.kind = ReplyRdata;
      default:  reply_request.kind = ReplyAck;
    endcase
  end

  assign reply_grants = (reply_request.kind == ReplyData) && !reply_request.failure;
  assign reply.valid   = reply_wanted != '0;
  assign reply.request = reply_request;
  assign reply_take    = reply.valid && reply.ready;

  // HELD OFFERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      probe_held_q <= 1'b0;
      dram_held_q  <= 1'b0;
      reply_held_q <= 1'b0;
    end else begin
      probe_held_q <= probe.valid && !probe.ready;
      dram_held_q  <= dram.valid && !dram.ready;
      reply_held_q <= reply.valid && !reply.ready;
    end
    probe_held_entry_q <= probe_entry;
    dram_held_entry_q  <= dram_entry;
    reply_held_entry_q <= reply_entry;
  end


  // The PUTM's word poison is read only for its write, the rest only by the entries.
  logic unused_fields;
  assign unused_fields = ^{reply_head.recovery, reply_head.tile_index, reply_head.word_poison};

endmodule
