// Transfer table of NI-out: command intake, address checks and the round-robin packet scheduler.
module scn_ni_out_table
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,
    input logic [       TileW-1:0] memory_tile_i,

    // COMMANDS
    input  logic     command_valid_i,
    input  command_t command_i,
    output logic     xfer_available_o,
    output logic     xfer_released_o,

    // REGION LOOKUPS
    output logic                     check_lookup_o,
    output logic        [PaddrW-1:0] check_addr_o,
    input  logic                     check_grant_i,
    output logic                     sched_lookup_o,
    output logic        [PaddrW-1:0] sched_addr_o,
    input  logic                     sched_grant_i,
    input  region_hit_t              lookup_result_i,
    input  logic                     lookup_epoch_i,
    output logic        [       1:0] unlanded_o,       // local sources looked up, not yet queued

    // INCARNATION TABLE
    output logic                    inc_read_o,
    output logic [       TileW-1:0] inc_read_tile_o,
    input  logic [IncarnationW-1:0] inc_read_data_i,

    // PACKETS
    output logic                     packet_valid_o,
    input  logic                     packet_ready_i,
    output noc_header_t              packet_header_o,
    output logic                     packet_local_o,
    output logic        [PaddrW-1:0] packet_source_o,
    output logic        [  WayW-1:0] packet_way_o,
    output logic                     packet_epoch_o,

    // DRAM READ JOBS AND THEIR RELEASES
    output logic                     job_valid_o,
    input  logic                     job_ready_i,
    output dma_job_t                 job_o,
    input  logic                     dma_release_valid_i,
    input  logic     [XferSlotW-1:0] dma_release_slot_i,
    output logic                     dma_release_ready_o,

    // REFUSALS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  localparam int unsigned SizeW = 32;
  localparam int unsigned CountW = $clog2(NumXferSlots + 1);
  localparam int unsigned RoomW = PacketLenW + 1;  // 1 to 256 bytes
  localparam int unsigned BlockLsb = $clog2(MaxPacketBytes);

  typedef struct packed {
    logic [DomainW-1:0] owner;
    logic [PaddrW-1:0]  ack;
    logic [PaddrW-1:0]  dest;
    logic [PaddrW-1:0]  source;
    logic [SizeW-1:0]   size;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  // Bytes a packet may take from addr before the end of its 256-byte block or, for a local source,
  // of its region. Regions are 1 KiB aligned, so only their last block can cut a packet short.
  function automatic logic [RoomW-1:0] block_room(logic [BlockLsb-1:0] offset);
    return RoomW'(MaxPacketBytes) - RoomW'(offset);
  endfunction

  function automatic logic region_last_block(logic [PaddrW-BlockLsb-1:0] block,
                                             logic [SizeLog2W-1:0] size_log2);
    logic [SizeLog2W-1:0] size;
    logic [PaddrW-BlockLsb-1:0] mask;
    size = (size_log2 < SizeLog2W'(RegionMinLog2)) ? SizeLog2W'(RegionMinLog2) : size_log2;
    mask = ((PaddrW - BlockLsb)'(1) << (size - SizeLog2W'(BlockLsb))) - 1'b1;
    return ((block & mask) == mask);
  endfunction

  // Tile that receives a packet for addr: DRAM space goes to the memory tile
  function automatic logic [TileW-1:0] tile_of(logic [PaddrW-1:0] addr);
    return addr[TileBit] ? addr[TileBit-1:TileLsb] : memory_tile_i;
  endfunction

  // A DRAM range must stay inside the region of its first byte.
  function automatic logic range_inside(logic [PaddrW-1:0] addr, logic [SizeW-1:0] size,
                                        logic [SizeLog2W-1:0] size_log2);
    logic [PaddrW-1:0] last;
    logic [SizeLog2W-1:0] shift;
    shift = (size_log2 < SizeLog2W'(RegionMinLog2)) ? SizeLog2W'(RegionMinLog2) : size_log2;
    last  = addr + PaddrW'(size) - 1'b1;
    return ((addr ^ last) >> shift) == '0;
  endfunction

  // SLOT FREE LIST
  logic [NumXferSlots-1:0] free_q;
  logic [NumXferSlots-1:0] free_first;
  logic [   XferSlotW-1:0] free_slot;
  logic                    release_valid;
  logic [   XferSlotW-1:0] release_slot;

  assign free_first = free_q & (~free_q + 1'b1);

  always_comb begin
    free_slot = '0;
    for (int slot = 0; slot < NumXferSlots; slot++) begin
      if (free_first[slot]) begin
        free_slot |= XferSlotW'(slot);
      end
    end
  end

  assign xfer_available_o = (free_q != '0);
  assign xfer_released_o  = release_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      if (command_valid_i) begin
        free_q[free_slot] <= 1'b0;
      end
      if (release_valid) begin
        free_q[release_slot] <= 1'b1;
      end
    end
  end

  // ENTRIES
  entry_t                 command_entry;
  logic                   command_bad;
  logic                   ram_read;
  logic   [XferSlotW-1:0] ram_read_slot;
  entry_t                 ram_entry;

  assign command_entry.owner = command_i.owner;
  assign command_entry.ack = command_i.ack[PaddrW-1:0];
  assign command_entry.dest = command_i.dest[PaddrW-1:0];
  assign command_entry.source = command_i.source[PaddrW-1:0];
  assign command_entry.size = command_i.size[SizeW-1:0];

  assign command_bad = (command_i.size[WordW-1:SizeW] != '0) || (command_i.size[SizeW-1:0] == '0)
      || (command_i.source[WordW-1:PaddrW] != '0) || (command_i.dest[WordW-1:PaddrW] != '0)
      || (command_i.ack[WordW-1:PaddrW] != '0);

  scn_ram_1r1w #(
      .Depth(NumXferSlots),
      .Width(EntryW)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(ram_read_slot),
      .rdata_o(ram_entry),
      .we_i   (command_valid_i),
      .waddr_i(free_slot),
      .wdata_i(command_entry)
  );

  // CHECK QUEUE
  // Commands wait here, slot and format flag only, while the checker works on an earlier one.
  typedef enum logic [2:0] {
    CheckIdle,
    CheckLoad,
    CheckSource,
    CheckDest,
    CheckDecide
  } check_state_e;

  check_state_e                 check_state_q;
  logic         [  XferSlotW:0] queue_q       [NumXferSlots];
  logic         [XferSlotW-1:0] queue_head_q;
  logic         [XferSlotW-1:0] queue_tail_q;
  logic         [   CountW-1:0] queue_count_q;
  logic                         check_bypass;
  logic                         check_start;
  logic                         queue_push;

  assign check_bypass = command_valid_i && (check_state_q == CheckIdle) && (queue_count_q == '0);
  assign check_start  = (check_state_q == CheckIdle) && (queue_count_q != '0);
  assign queue_push   = command_valid_i && !check_bypass;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (check_start) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + CountW'(queue_push) - CountW'(check_start);
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_tail_q] <= {command_bad, free_slot};
    end
  end

  // CHECKER
  logic   [XferSlotW-1:0] check_slot_q;
  logic                   check_bad_q;
  entry_t                 check_entry_q;
  logic                   source_ok_q;
  logic                   dest_ok_q;
  logic   [SizeLog2W-1:0] source_size_q;
  logic   [SizeLog2W-1:0] dest_size_q;
  logic   [     WayW-1:0] source_way_q;
  logic                   source_epoch_q;
  logic                   check_allowed;
  logic                   source_dram;
  logic                   dest_dram;
  logic                   dest_own;
  logic                   source_other;
  logic                   source_remote;
  logic                   source_stream;
  logic                   ack_far;
  logic                   dram_bad;
  logic                   ack_bad;
  logic                   ack_split;
  logic                   refuse;
  logic   [   PaddrW-1:0] refuse_addr;
  logic                   check_accept;
  logic                   check_fast;
  logic                   check_err_valid;
  logic                   check_done;

  assign check_lookup_o = (check_state_q == CheckSource) || (check_state_q == CheckDest);
  assign check_addr_o   = (check_state_q == CheckDest) ? check_entry_q.dest : check_entry_q.source;

  scn_ni_out_permit u_check_permit (
      .tile_id_i(tile_id_i),
      .addr_i   (check_addr_o),
      .domain_i (check_entry_q.owner),
      .write_i  (check_state_q == CheckDest),
      .dram_i   (1'b1),
      .result_i (lookup_result_i),
      .allowed_o(check_allowed)
  );

  // A DRAM source is pulled from the memory tile in the spm build and read in bursts in the cache build.
  assign source_dram = !check_entry_q.source[TileBit];
  assign dest_dram = !check_entry_q.dest[TileBit];
  assign source_other = !source_dram && (check_entry_q.source[TileBit-1:TileLsb] != tile_id_i);
  assign source_remote = source_other || (Spm && source_dram);
  assign source_stream = !Spm && source_dram;

  // The cache build credits a DRAM destination and a DRAM source to the own window itself, so their
  // counter must be local.
  assign ack_bad = (check_entry_q.ack != '0) && !check_entry_q.ack[TileBit];
  assign ack_split = source_remote && !dest_dram && (check_entry_q.ack != '0)
      && (check_entry_q.ack[TileBit-1:TileLsb] != check_entry_q.dest[TileBit-1:TileLsb]);
  assign dest_own = !dest_dram && (check_entry_q.dest[TileBit-1:TileLsb] == tile_id_i);
  assign ack_far = !Spm && (dest_dram || (source_dram && dest_own)) && (check_entry_q.ack != '0)
      && (check_entry_q.ack[TileBit-1:TileLsb] != tile_id_i);
  assign dram_bad = (dest_dram && (source_dram || source_other)) || (source_dram && !range_inside(
      check_entry_q.source, check_entry_q.size, source_size_q
  )) || (dest_dram && !range_inside(
      check_entry_q.dest, check_entry_q.size, dest_size_q
  ));
  assign refuse = check_bad_q || !source_ok_q || !dest_ok_q || ack_bad || ack_split || ack_far || dram_bad;

  always_comb begin
    if (check_bad_q || !source_ok_q) begin
      refuse_addr = check_entry_q.source;
    end else if (!dest_ok_q) begin
      refuse_addr = check_entry_q.dest;
    end else if (ack_bad || ack_split || ack_far) begin
      refuse_addr = check_entry_q.ack;
    end else if (source_dram) begin
      refuse_addr = check_entry_q.source;
    end else begin
      refuse_addr = check_entry_q.dest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_state_q <= CheckIdle;
    end else begin
      unique case (check_state_q)
        CheckIdle: begin
          if (check_bypass) begin
            check_state_q <= CheckSource;
          end else if (check_start) begin
            check_state_q <= CheckLoad;
          end
        end
        CheckLoad: check_state_q <= CheckSource;
        CheckSource: begin
          if (check_grant_i) begin
            check_state_q <= CheckDest;
          end
        end
        CheckDest: begin
          if (check_grant_i) begin
            check_state_q <= CheckDecide;
          end
        end
        CheckDecide: begin
          if (check_done) begin
            check_state_q <= CheckIdle;
          end
        end
        default:   check_state_q <= CheckIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_bypass) begin
      check_slot_q  <= free_slot;
      check_bad_q   <= command_bad;
      check_entry_q <= command_entry;
    end else if (check_start) begin
      {check_bad_q, check_slot_q} <= queue_q[queue_head_q];
    end
    if (check_state_q == CheckLoad) begin
      check_entry_q <= ram_entry;
    end
    if ((check_state_q == CheckSource) && check_grant_i) begin
      source_ok_q    <= check_allowed;
      source_size_q  <= lookup_result_i.region.size_log2;
      source_way_q   <= lookup_result_i.region.way;
      source_epoch_q <= lookup_epoch_i;
    end
    if ((check_state_q == CheckDest) && check_grant_i) begin
      dest_ok_q   <= check_allowed;
      dest_size_q <= lookup_result_i.region.size_log2;
    end
  end

  // SCHEDULER
  typedef enum logic [2:0] {
    SchedIdle,
    SchedEntry,
    SchedCheck,
    SchedStamp,
    SchedEmit
  } sched_state_e;

  sched_state_e                    sched_state_q;
  logic         [NumXferSlots-1:0] active_q;
  logic         [NumXferSlots-1:0] remote_q;
  logic         [NumXferSlots-1:0] stream_q;
  logic         [       SizeW-1:0] done_q          [NumXferSlots];
  logic         [NumXferSlots-1:0] rr_mask_q;
  logic         [NumXferSlots-1:0] rr_masked;
  logic         [NumXferSlots-1:0] rr_candidates;
  logic         [NumXferSlots-1:0] rr_pick;
  logic         [   XferSlotW-1:0] pick_slot;
  logic                            sched_start;

  logic         [   XferSlotW-1:0] sched_slot_q;
  logic         [       SizeW-1:0] sched_done_q;
  logic         [      PaddrW-1:0] cur_source_q;
  logic         [      PaddrW-1:0] cur_dest_q;
  logic         [       SizeW-1:0] remaining_q;
  logic         [     DomainW-1:0] owner_q;
  logic         [      PaddrW-1:0] ack_q;
  logic                            sched_remote_q;
  logic                            sched_stream_q;
  logic                            source_pass_q;
  logic                            sched_epoch_q;
  logic         [       RoomW-1:0] room_q;
  logic         [        WayW-1:0] way_q;
  logic                            inc_own_q;
  logic         [IncarnationW-1:0] stamp_q;
  logic         [       RoomW-1:0] length_q;
  logic                            sched_allowed;
  logic         [       RoomW-1:0] dest_room;
  logic         [       RoomW-1:0] length;
  logic                            last_packet;
  logic                            emit;
  logic                            hand;
  logic                            sched_err_valid;
  logic                            sched_release;
  logic                            sched_continue;
  logic         [NumXferSlots-1:0] sched_others;
  logic         [       TileW-1:0] reply_tile;

  assign rr_masked = active_q & rr_mask_q;
  assign rr_candidates = (rr_masked != '0) ? rr_masked : active_q;
  assign rr_pick = rr_candidates & (~rr_candidates + 1'b1);

  always_comb begin
    pick_slot = '0;
    for (int slot = 0; slot < NumXferSlots; slot++) begin
      if (rr_pick[slot]) begin
        pick_slot |= XferSlotW'(slot);
      end
    end
  end

  // The checker reads the entry RAM first; the scheduler starts in a cycle it leaves free.
  assign sched_start = (sched_state_q == SchedIdle) && (active_q != '0) && !check_start;
  assign ram_read = check_start || sched_start;
  assign ram_read_slot = check_start ? queue_q[queue_head_q][XferSlotW-1:0] : pick_slot;

  // A transfer alone in the table skips the entry read: the checker hands it over directly.
  assign check_accept = (check_state_q == CheckDecide) && !refuse;
  assign check_fast = check_accept && (sched_state_q == SchedIdle) && (active_q == '0);

  assign sched_lookup_o = (sched_state_q == SchedCheck) && !sched_remote_q;
  assign sched_addr_o = cur_source_q;

  scn_ni_out_permit u_sched_permit (
      .tile_id_i(tile_id_i),
      .addr_i   (cur_source_q),
      .domain_i (owner_q),
      .write_i  (1'b0),
      .dram_i   (1'b1),
      .result_i (lookup_result_i),
      .allowed_o(sched_allowed)
  );

  // A WRITE is stamped for its ack tile (the own tile without one), a READ for its return tile.
  always_comb begin
    inc_read_o = 1'b0;
    reply_tile = tile_id_i;
    if (check_fast) begin
      inc_read_o = 1'b1;
      if (source_remote) begin
        reply_tile = tile_of(check_entry_q.dest);
      end else if (check_entry_q.ack != '0) begin
        reply_tile = check_entry_q.ack[TileBit-1:TileLsb];
      end
    end else if ((sched_state_q == SchedCheck) && (sched_remote_q || sched_grant_i)) begin
      inc_read_o = 1'b1;
      if (sched_remote_q) begin
        reply_tile = tile_of(cur_dest_q);
      end else if (ack_q != '0) begin
        reply_tile = ack_q[TileBit-1:TileLsb];
      end
    end
  end

  assign inc_read_tile_o = reply_tile;

  assign dest_room = block_room(cur_dest_q[BlockLsb-1:0]);

  always_comb begin
    length = room_q;
    if (dest_room < length) begin
      length = dest_room;
    end
    if (remaining_q < SizeW'(length)) begin
      length = RoomW'(remaining_q);
    end
  end

  assign last_packet = (remaining_q == SizeW'(length_q));
  assign emit = packet_valid_o && packet_ready_i;
  assign hand = job_valid_o && job_ready_i;
  assign sched_err_valid = (sched_state_q == SchedEmit) && !source_pass_q;

  // A transfer alone in the table goes on with its next packet from the registers it holds.
  assign sched_others = active_q & ~(NumXferSlots'(1) << sched_slot_q);
  assign sched_continue = emit && !last_packet && (sched_others == '0);
  assign sched_release = (emit && last_packet) || (sched_err_valid && err_ready_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sched_state_q <= SchedIdle;
      active_q      <= '0;
      rr_mask_q     <= '1;
    end else begin
      unique case (sched_state_q)
        SchedIdle: begin
          if (check_fast) begin
            sched_state_q <= SchedStamp;
          end else if (sched_start) begin
            sched_state_q <= SchedEntry;
          end
        end
        SchedEntry: sched_state_q <= SchedCheck;
        SchedCheck: begin
          if (inc_read_o) begin
            sched_state_q <= SchedStamp;
          end
        end
        SchedStamp: sched_state_q <= SchedEmit;
        SchedEmit: begin
          if (sched_continue) begin
            sched_state_q <= SchedCheck;
          end else if (emit || job_valid_o || sched_release) begin
            sched_state_q <= SchedIdle;
          end
        end
        default: sched_state_q <= SchedIdle;
      endcase

      if (sched_start) begin
        rr_mask_q <= ~(rr_pick | (rr_pick - 1'b1));
      end
      if (check_accept) begin
        active_q[check_slot_q] <= 1'b1;
      end
      if (sched_release || hand) begin
        active_q[sched_slot_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_accept) begin
      remote_q[check_slot_q] <= source_remote;
      stream_q[check_slot_q] <= source_stream;
      done_q[check_slot_q]   <= '0;
    end
    if (emit) begin
      done_q[sched_slot_q] <= sched_done_q + SizeW'(length_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_fast) begin
      sched_slot_q   <= check_slot_q;
      sched_done_q   <= '0;
      cur_source_q   <= check_entry_q.source;
      cur_dest_q     <= check_entry_q.dest;
      remaining_q    <= check_entry_q.size;
      owner_q        <= check_entry_q.owner;
      ack_q          <= check_entry_q.ack;
      sched_remote_q <= source_remote;
      sched_stream_q <= source_stream;
      source_pass_q  <= 1'b1;
      way_q          <= source_way_q;
      sched_epoch_q  <= source_epoch_q;
      if (!source_remote && region_last_block(
              check_entry_q.source[PaddrW-1:BlockLsb], source_size_q
          )) begin
        room_q <= block_room(check_entry_q.source[BlockLsb-1:0]);
      end else if (source_remote) begin
        room_q <= block_room(check_entry_q.source[BlockLsb-1:0]);
      end else begin
        room_q <= RoomW'(MaxPacketBytes);
      end
    end else if (sched_start) begin
      sched_slot_q <= pick_slot;
    end

    if (sched_continue) begin
      sched_done_q <= sched_done_q + SizeW'(length_q);
      cur_source_q <= cur_source_q + PaddrW'(length_q);
      cur_dest_q   <= cur_dest_q + PaddrW'(length_q);
      remaining_q  <= remaining_q - SizeW'(length_q);
    end

    if (sched_state_q == SchedEntry) begin
      sched_done_q   <= done_q[sched_slot_q];
      cur_source_q   <= ram_entry.source + PaddrW'(done_q[sched_slot_q]);
      cur_dest_q     <= ram_entry.dest + PaddrW'(done_q[sched_slot_q]);
      remaining_q    <= ram_entry.size - done_q[sched_slot_q];
      owner_q        <= ram_entry.owner;
      ack_q          <= ram_entry.ack;
      sched_remote_q <= remote_q[sched_slot_q];
      sched_stream_q <= stream_q[sched_slot_q];
    end

    if ((sched_state_q == SchedCheck) && inc_read_o) begin
      source_pass_q <= sched_remote_q || sched_allowed;
      way_q         <= lookup_result_i.region.way;
      sched_epoch_q <= lookup_epoch_i;
      if (sched_remote_q || region_last_block(
              cur_source_q[PaddrW-1:BlockLsb], lookup_result_i.region.size_log2
          )) begin
        room_q <= block_room(cur_source_q[BlockLsb-1:0]);
      end else begin
        room_q <= RoomW'(MaxPacketBytes);
      end
    end

    if (inc_read_o) begin
      inc_own_q <= (reply_tile == tile_id_i);
    end

    if (sched_state_q == SchedStamp) begin
      stamp_q  <= inc_own_q ? incarnation_i : inc_read_data_i;
      length_q <= length;
    end
  end

  // PACKET
  // The packet goes straight into the source queue, which takes it in the cycle it is offered.
  assign packet_valid_o = (sched_state_q == SchedEmit) && source_pass_q && !sched_stream_q;

  // A transfer from DRAM leaves the round robin whole, as a job for the burst reader. While the reader
  // has no room for it, it keeps its turn in the round robin and the others go on.
  assign job_valid_o = (sched_state_q == SchedEmit) && source_pass_q && sched_stream_q;
  assign job_o.slot = sched_slot_q;
  assign job_o.source = cur_source_q;
  assign job_o.dest = cur_dest_q;
  assign job_o.size = remaining_q;
  assign job_o.owner = owner_q;
  assign job_o.ack = ack_q;
  assign job_o.stamp = stamp_q;

  always_comb begin
    packet_header_o             = '0;
    packet_header_o.incarnation = stamp_q;
    packet_header_o.ack_addr    = ack_q;
    packet_header_o.domain      = owner_q;
    packet_header_o.length      = PacketLenW'(length_q - 1'b1);
    packet_header_o.source_tile = tile_id_i;
    if (sched_remote_q) begin
      packet_header_o.opcode      = OpRead;
      packet_header_o.dest_tile   = tile_of(cur_source_q);
      packet_header_o.target      = cur_source_q;
      packet_header_o.return_addr = cur_dest_q;
    end else begin
      packet_header_o.opcode    = OpWrite;
      packet_header_o.dest_tile = tile_of(cur_dest_q);
      packet_header_o.target    = cur_dest_q;
    end
  end

  assign packet_local_o = !sched_remote_q;
  assign packet_source_o = cur_source_q;
  assign packet_way_o = way_q;
  assign packet_epoch_o = sched_epoch_q;

  // UNLANDED SOURCES
  // A local source counts in the epoch of its lookup until the source queue takes its packet. The
  // check's source lookup counts too, as the first packet of a transfer alone in the table reads
  // under it.
  logic check_watch;
  logic sched_watch;

  assign check_watch = (check_state_q inside {CheckDest, CheckDecide}) && source_ok_q && !source_remote
      && !source_stream;
  assign sched_watch = (sched_state_q inside {SchedStamp, SchedEmit}) && source_pass_q && !sched_remote_q
      && !sched_stream_q;
  assign unlanded_o[0] = (check_watch && !source_epoch_q) || (sched_watch && !sched_epoch_q);
  assign unlanded_o[1] = (check_watch && source_epoch_q) || (sched_watch && sched_epoch_q);

  // RELEASE AND REFUSAL
  // The scheduler's release wins the one release pulse of a cycle; a refusal waits for it.
  assign check_err_valid = (check_state_q == CheckDecide) && refuse && !sched_err_valid && !sched_release;
  assign check_done = check_accept || (check_err_valid && err_ready_i);
  assign dma_release_ready_o = !sched_release && !(check_err_valid && err_ready_i);
  assign release_valid = sched_release || (check_err_valid && err_ready_i) || dma_release_valid_i;

  always_comb begin
    if (sched_release) begin
      release_slot = sched_slot_q;
    end else if (check_err_valid && err_ready_i) begin
      release_slot = check_slot_q;
    end else begin
      release_slot = dma_release_slot_i;
    end
  end

  assign err_valid_o = sched_err_valid || check_err_valid;

  always_comb begin
    err_report_o.cls = ErrCommandRefused;
    if (sched_err_valid) begin
      err_report_o.addr   = cur_source_q;
      err_report_o.source = report_source(ReqNiOut, tile_id_i, owner_q);
    end else begin
      err_report_o.addr   = refuse_addr;
      err_report_o.source = report_source(ReqNiOut, tile_id_i, check_entry_q.owner);
    end
  end

endmodule
