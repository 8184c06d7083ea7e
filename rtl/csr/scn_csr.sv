// APB4 register block: region table access, reconfiguration, maintenance, error log and tile settings.
module scn_csr
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0,
    parameter bit ReconfPresent = 1'b1,
    parameter bit MaintPresent = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is open to every protection type, so PPROT is not decoded.
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // TILE
    input logic [TileW-1:0] tile_id_i,
    input logic             init_done_i,

    // REGION TABLE
    scn_art_config_if.csr art_config,

    // RECONFIGURATION
    output logic                  reconf_start_o,
    output logic                  reconf_abort_o,
    input  logic                  reconf_aborted_i,
    output logic                  reconf_unlock_o,
    output logic [RegionIdxW-1:0] reconf_index_o,
    input  logic                  reconf_busy_i,
    input  logic                  reconf_done_i,
    input  logic                  reconf_refused_i,

    // MAINTENANCE
    output logic              maint_start_o,
    output logic              maint_clean_o,
    output logic              maint_invalidate_o,
    output logic              maint_set_way_o,
    output logic [  WayW-1:0] maint_way_o,
    output logic [PaddrW-1:0] maint_addr_o,
    input  logic              maint_busy_i,
    input  logic              maint_done_i,
    input  logic              maint_refused_i,

    // PATROL SCRUBBER
    scn_scrub_if.control scrub[NumBanks],

    // ERRORS
           scn_err_if.log err_reports[NumErrReporters],
    output logic          irq_o,

    // INCARNATION TABLE, NI-out read port
    input  logic                    inc_read_i,
    input  logic [       TileW-1:0] inc_read_tile_i,
    output logic [IncarnationW-1:0] inc_read_data_o,

    // INCARNATION TABLE, queue stamp read ports of NI-in and the core port
    input  logic                    inc_follow_read_i,
    input  logic [       TileW-1:0] inc_follow_tile_i,
    output logic [IncarnationW-1:0] inc_follow_data_o,
    input  logic                    inc_core_read_i,
    input  logic [       TileW-1:0] inc_core_tile_i,
    output logic [IncarnationW-1:0] inc_core_data_o,

    output csr_config_t config_o
);

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned ErrCountW = 16;

  // Field positions
  localparam int unsigned BaseLoW = 32 - RegionMinLog2;  // base bits in ART_BASE_LO
  localparam int unsigned BaseHiW = RegionBaseW - BaseLoW;
  localparam int unsigned CtlValid = 0;
  localparam int unsigned CtlKind = 1;
  localparam int unsigned CtlSize = 3;
  localparam int unsigned CtlWay = 9;
  localparam int unsigned CtlOwner = 13;
  localparam int unsigned CtlLocalRead = 17;
  localparam int unsigned CtlLocalWrite = 18;
  localparam int unsigned CtlRemoteRead = 19;
  localparam int unsigned CtlRemoteWrite = 20;
  localparam int unsigned ArtDrainingBit = 1;
  localparam int unsigned ReconfUnlockBit = 1;
  localparam int unsigned ReconfAbortBit = 2;
  localparam int unsigned ReconfIndexLsb = 8;
  localparam int unsigned MaintCleanBit = 1;
  localparam int unsigned MaintInvalidateBit = 2;
  localparam int unsigned MaintSetWayBit = 3;
  localparam int unsigned MaintWayLsb = 8;
  localparam int unsigned ClassWordW = $clog2(ErrClassStride);
  localparam int unsigned ClassIndexW = 4;

  // APB PHASES
  logic                access;
  logic                base_ready;
  logic                inc_data_read;
  logic                inc_data_q;
  logic                art_wait;
  logic                transfer;
  logic                write_accept;
  logic                unmapped;
  logic                read_only;
  logic [ApbDataW-1:0] read_value;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] merged;

  // No transfer completes in reset or during the initialisation walk.
  assign access        = psel && penable;
  assign base_ready    = rst_ni && init_done_i;
  assign inc_data_read = !pwrite && (paddr == RegIncTableData);
  assign pready        = base_ready && (!inc_data_read || inc_data_q) && !art_wait;
  assign transfer      = access && pready;
  assign pslverr       = transfer && (unmapped || (pwrite && read_only));
  assign write_accept  = transfer && pwrite && !unmapped && !read_only;
  assign prdata        = (access && !pwrite) ? read_value : '0;

  always_comb begin
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      byte_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (pwdata & byte_mask);

  // STORAGE
  logic [RegionIdxW-1:0] art_index_q;
  logic reconf_unlock_q;
  logic [RegionIdxW-1:0] reconf_index_q;
  logic reconf_start_q;
  logic reconf_done_q;
  logic reconf_refused_q;
  logic reconf_abort_q;
  logic reconf_aborted_q;
  logic maint_clean_q;
  logic maint_invalidate_q;
  logic maint_set_way_q;
  logic [WayW-1:0] maint_way_q;
  logic [PaddrW-1:0] maint_addr_q;
  logic maint_start_q;
  logic maint_done_q;
  logic maint_refused_q;
  logic [NumErrClasses-1:0] err_irq_enable_q;
  logic [IncarnationW-1:0] incarnation_q;
  logic [TileW-1:0] inc_index_q;
  logic [31:0] remote_timeout_q;
  logic [TileW-1:0] memory_tile_q;
  logic irq_enable_q;
  logic [IncarnationW-1:0] inc_ram_data;
  logic [IncarnationW-1:0] inc_table_data;  // zero for an entry not written since reset

  // ERROR LOG
  logic [NumErrReporters-1:0] report_valid;
  err_report_t report[NumErrReporters];
  logic [NumErrClasses-1:0] status_clear;
  logic [NumErrClasses-1:0] count_clear;
  logic [NumErrClasses-1:0] err_status;
  logic [ErrCountW-1:0] err_count[NumErrClasses];
  logic [PaddrW-1:0] err_addr[NumErrClasses];
  logic [ErrSourceW-1:0] err_source[NumErrClasses];
  logic first_valid;
  err_class_e first_class;

  for (genvar reporter = 0; reporter < NumErrReporters; reporter++) begin : g_reporter
    assign report_valid[reporter] = err_reports[reporter].valid;
    assign report[reporter]       = err_reports[reporter].report;
  end

  scn_err_log #(
      .CountW(ErrCountW)
  ) u_err_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .report_valid_i(report_valid),
      .report_i      (report),
      .status_clear_i(status_clear),
      .count_clear_i (count_clear),
      .status_o      (err_status),
      .count_o       (err_count),
      .addr_o        (err_addr),
      .source_o      (err_source),
      .first_valid_o (first_valid),
      .first_class_o (first_class)
  );

  // PER-CLASS DECODE
  logic                   class_window;
  logic [ClassIndexW-1:0] class_index;
  logic [            1:0] class_word;
  logic                   class_known;

  assign class_window = paddr[ApbAddrW-1:ClassIndexW+ClassWordW]
      == RegErrClassBase[ApbAddrW-1:ClassIndexW+ClassWordW];
  assign class_index = paddr[ClassWordW+:ClassIndexW];
  assign class_word = paddr[2+:2];
  assign class_known = class_window && (32'(class_index) < NumErrClasses) && (paddr[1:0] == 2'd0);

  // PATROL SCRUBBER
  logic [ApbDataW-1:0] scrub_control;
  logic [ApbDataW-1:0] scrub_progress;
  logic [ApbDataW-1:0] scrub_corrected;
  logic [ApbDataW-1:0] scrub_uncorrectable;

  // READ MUX
  region_t shadow_entry;
  region_t active_entry;
  logic    interrupt;

  assign shadow_entry = art_config.read_shadow;
  assign active_entry = art_config.read_active;
  assign interrupt    = |(err_status & err_irq_enable_q);

  // The base goes to its own registers, so the control word leaves it unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ApbDataW-1:0] control_word(region_t entry);
    logic [ApbDataW-1:0] word;
    word                     = '0;
    word[CtlValid]           = entry.valid;
    word[CtlKind+:2]         = entry.kind;
    word[CtlSize+:SizeLog2W] = entry.size_log2;
    word[CtlWay+:WayW]       = entry.way;
    word[CtlOwner+:DomainW]  = entry.owner;
    word[CtlLocalRead]       = entry.local_perm.read;
    word[CtlLocalWrite]      = entry.local_perm.write;
    word[CtlRemoteRead]      = entry.remote_perm.read;
    word[CtlRemoteWrite]     = entry.remote_perm.write;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    read_value = '0;
    unmapped   = 1'b0;
    read_only  = 1'b0;
    if (class_known) begin
      read_only = class_word != 2'd0;
      case (class_word)
        2'd0:    read_value[ErrCountW-1:0] = err_count[class_index];
        2'd1:    read_value = err_addr[class_index][31:0];
        2'd2:    read_value[PaddrW-33:0] = err_addr[class_index][PaddrW-1:32];
        default: read_value[ErrSourceW-1:0] = err_source[class_index];
      endcase
    end else begin
      case (paddr)
        RegId: begin
          read_value = IdValue;
          read_only  = 1'b1;
        end
        RegTile: begin
          read_value[TileW-1:0] = tile_id_i;
          read_only = 1'b1;
        end
        RegStatus: begin
          read_value[0] = init_done_i;
          read_value[1] = reconf_busy_i;
          read_value[2] = Spm;
          read_value[3] = ReconfPresent;
          read_value[4] = MaintPresent;
          read_only     = 1'b1;
        end
        RegArtIndex:      read_value[RegionIdxW-1:0] = art_index_q;
        RegArtBaseLo:     read_value[31:RegionMinLog2] = shadow_entry.base[BaseLoW-1:0];
        RegArtBaseHi:     read_value[BaseHiW-1:0] = shadow_entry.base[RegionBaseW-1:BaseLoW];
        RegArtControl:    read_value = control_word(shadow_entry);
        RegArtCommit:     read_value[ArtDrainingBit] = art_config.fence_busy;
        RegArtActiveLo: begin
          read_value[31:RegionMinLog2] = active_entry.base[BaseLoW-1:0];
          read_only = 1'b1;
        end
        RegArtActiveHi: begin
          read_value[BaseHiW-1:0] = active_entry.base[RegionBaseW-1:BaseLoW];
          read_only = 1'b1;
        end
        RegArtActiveCtl: begin
          read_value = control_word(active_entry);
          read_only  = 1'b1;
        end
        RegReconfControl: begin
          read_value[ReconfUnlockBit] = reconf_unlock_q;
          read_value[ReconfIndexLsb+:RegionIdxW] = reconf_index_q;
        end
        RegReconfStatus: begin
          read_value[0] = reconf_busy_i;
          read_value[1] = reconf_done_q;
          read_value[2] = reconf_refused_q;
          read_value[3] = reconf_aborted_q;
          read_only     = 1'b1;
        end
        RegMaintControl: begin
          read_value[MaintCleanBit] = maint_clean_q;
          read_value[MaintInvalidateBit] = maint_invalidate_q;
          read_value[MaintSetWayBit] = maint_set_way_q;
          read_value[MaintWayLsb+:WayW] = maint_way_q;
        end
        RegMaintAddrLo:   read_value = maint_addr_q[31:0];
        RegMaintAddrHi:   read_value[PaddrW-33:0] = maint_addr_q[PaddrW-1:32];
        RegMaintStatus: begin
          read_value[0] = maint_busy_i;
          read_value[1] = maint_done_q;
          read_value[2] = maint_refused_q;
          read_only     = 1'b1;
        end
        RegScrubControl: begin
          read_value = scrub_control;
        end
        RegScrubProgress: begin
          read_value = scrub_progress;
          read_only  = 1'b1;
        end
        RegScrubCorrected: begin
          read_value = scrub_corrected;
        end
        RegScrubUncorrected: begin
          read_value = scrub_uncorrectable;
        end
        RegErrStatus:     read_value[NumErrClasses-1:0] = err_status;
        RegErrIrqEnable:  read_value[NumErrClasses-1:0] = err_irq_enable_q;
        RegErrFirstClass: begin
          read_value[31] = first_valid;
          read_value[3:0] = first_class;
          read_only = 1'b1;
        end
        RegIncarnation:   read_value[IncarnationW-1:0] = incarnation_q;
        RegIncTableIndex: read_value[TileW-1:0] = inc_index_q;
        RegIncTableData:  read_value[IncarnationW-1:0] = inc_table_data;
        RegRemoteTimeout: read_value = remote_timeout_q;
        RegMemoryTile:    read_value[TileW-1:0] = memory_tile_q;
        RegIrqStatus: begin
          read_value[0] = interrupt;
          read_only     = 1'b1;
        end
        RegIrqEnable:     read_value[0] = irq_enable_q;
        default:          unmapped = 1'b1;
      endcase
    end
  end

  // WRITE DECODE
  function automatic logic write_to(logic [ApbAddrW-1:0] offset);
    return write_accept && (paddr == offset);
  endfunction

  always_comb begin
    status_clear = '0;
    count_clear  = '0;
    if (write_to(RegErrStatus)) begin
      status_clear = pwdata[NumErrClasses-1:0] & byte_mask[NumErrClasses-1:0];
    end
    if (write_accept && class_known && (class_word == 2'd0) && (pstrb != '0)) begin
      count_clear[class_index] = 1'b1;
    end
  end

  // PATROL SCRUBBER REGISTERS
  scn_scrub_regs u_scrub_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .control_write_i      (write_to(RegScrubControl)),
      .control_data_i       (merged),
      .corrected_clear_i    (write_to(RegScrubCorrected) && (pstrb != '0)),
      .uncorrectable_clear_i(write_to(RegScrubUncorrected) && (pstrb != '0)),
      .control_o            (scrub_control),
      .progress_o           (scrub_progress),
      .corrected_o          (scrub_corrected),
      .uncorrectable_o      (scrub_uncorrectable),
      .banks                (scrub)
  );

  // REGION TABLE SHADOW
  // Field writes merge into the shadow record of ART_INDEX as the table returns it.
  region_t shadow_next;

  always_comb begin
    shadow_next = shadow_entry;
    if (paddr == RegArtBaseLo) begin
      shadow_next.base[BaseLoW-1:0] = merged[31:RegionMinLog2];
    end
    if (paddr == RegArtBaseHi) begin
      shadow_next.base[RegionBaseW-1:BaseLoW] = merged[BaseHiW-1:0];
    end
    if (paddr == RegArtControl) begin
      shadow_next.valid = merged[CtlValid];
      shadow_next.kind = region_kind_e'(merged[CtlKind+:2]);
      shadow_next.size_log2 = merged[CtlSize+:SizeLog2W];
      shadow_next.way = merged[CtlWay+:WayW];
      shadow_next.owner = merged[CtlOwner+:DomainW];
      shadow_next.local_perm.read = merged[CtlLocalRead];
      shadow_next.local_perm.write = merged[CtlLocalWrite];
      shadow_next.remote_perm.read = merged[CtlRemoteRead];
      shadow_next.remote_perm.write = merged[CtlRemoteWrite];
    end
  end

  assign art_config.shadow_index = art_index_q;
  assign art_config.shadow_entry = shadow_next;
  assign art_config.shadow_write = write_to(
      RegArtBaseLo
  ) || write_to(
      RegArtBaseHi
  ) || write_to(
      RegArtControl
  );
  assign art_config.commit = write_to(RegArtCommit) && merged[0];
  assign art_config.commit_index = art_index_q;

  // The table fences with every commit
  assign art_config.fence = 1'b0;
  assign art_config.removed_valid = 1'b0;
  assign art_config.removed_index = '0;
  assign art_config.removed_entry = '0;

  // REGISTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      art_index_q        <= '0;
      reconf_unlock_q    <= 1'b0;
      reconf_index_q     <= '0;
      maint_clean_q      <= 1'b0;
      maint_invalidate_q <= 1'b0;
      maint_set_way_q    <= 1'b0;
      maint_way_q        <= '0;
      maint_addr_q       <= '0;
      err_irq_enable_q   <= '0;
      incarnation_q      <= '0;
      inc_index_q        <= '0;
      remote_timeout_q   <= '0;
      memory_tile_q      <= '0;
      irq_enable_q       <= 1'b0;
    end else begin
      if (write_to(RegArtIndex)) begin
        art_index_q <= merged[RegionIdxW-1:0];
      end
      if (write_to(RegReconfControl)) begin
        reconf_unlock_q <= merged[ReconfUnlockBit];
        reconf_index_q  <= merged[ReconfIndexLsb+:RegionIdxW];
      end
      if (write_to(RegMaintControl)) begin
        maint_clean_q      <= merged[MaintCleanBit];
        maint_invalidate_q <= merged[MaintInvalidateBit];
        maint_set_way_q    <= merged[MaintSetWayBit];
        maint_way_q        <= merged[MaintWayLsb+:WayW];
      end
      if (write_to(RegMaintAddrLo)) begin
        maint_addr_q[31:0] <= merged;
      end
      if (write_to(RegMaintAddrHi)) begin
        maint_addr_q[PaddrW-1:32] <= merged[PaddrW-33:0];
      end
      if (write_to(RegErrIrqEnable)) begin
        err_irq_enable_q <= merged[NumErrClasses-1:0];
      end
      if (write_to(RegIncarnation)) begin
        incarnation_q <= merged[IncarnationW-1:0];
      end
      if (write_to(RegIncTableIndex)) begin
        inc_index_q <= merged[TileW-1:0];
      end
      if (write_to(RegRemoteTimeout)) begin
        remote_timeout_q <= merged;
      end
      if (write_to(RegMemoryTile)) begin
        memory_tile_q <= merged[TileW-1:0];
      end
      if (write_to(RegIrqEnable)) begin
        irq_enable_q <= merged[0];
      end
    end
  end

  // START PULSES AND STATUS
  // A start clears done and refused, and a status pulse in the same cycle sets them again.
  logic reconf_start;
  logic reconf_abort;
  logic maint_start;

  assign reconf_start = write_to(RegReconfControl) && merged[0];
  assign reconf_abort = write_to(RegReconfControl) && merged[ReconfAbortBit];
  assign maint_start  = write_to(RegMaintControl) && merged[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reconf_start_q   <= 1'b0;
      reconf_done_q    <= 1'b0;
      reconf_refused_q <= 1'b0;
      reconf_abort_q   <= 1'b0;
      reconf_aborted_q <= 1'b0;
      maint_start_q    <= 1'b0;
      maint_done_q     <= 1'b0;
      maint_refused_q  <= 1'b0;
    end else begin
      reconf_start_q   <= reconf_start;
      reconf_done_q    <= reconf_done_i || (reconf_done_q && !reconf_start);
      reconf_refused_q <= reconf_refused_i || (reconf_refused_q && !reconf_start);
      reconf_abort_q   <= reconf_abort;
      reconf_aborted_q <= reconf_aborted_i || (reconf_aborted_q && !reconf_start);
      maint_start_q    <= maint_start;
      maint_done_q     <= maint_done_i || (maint_done_q && !maint_start);
      maint_refused_q  <= maint_refused_i || (maint_refused_q && !maint_start);
    end
  end

  // REGION TABLE READ PORT
  // The table answers a read index in the next cycle. A start write presents its entry for the
  // reconfiguration unit to check in the start cycle, and the unit takes the read index in that cycle,
  // so a region table access right after it waits one cycle.
  logic art_register;
  logic art_stale_q;

  assign art_config.read_index = reconf_start ? merged[ReconfIndexLsb+:RegionIdxW] : art_index_q;
  assign art_register = (paddr >= RegArtIndex) && (paddr <= RegArtActiveCtl);
  assign art_wait = art_stale_q && art_register;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      art_stale_q <= 1'b0;
    end else begin
      art_stale_q <= ReconfPresent && reconf_start_q;
    end
  end

  assign reconf_start_o     = reconf_start_q;
  assign reconf_abort_o     = reconf_abort_q;
  assign reconf_unlock_o    = reconf_unlock_q;
  assign reconf_index_o     = reconf_index_q;
  assign maint_start_o      = maint_start_q;
  assign maint_clean_o      = maint_clean_q;
  assign maint_invalidate_o = maint_invalidate_q;
  assign maint_set_way_o    = maint_set_way_q;
  assign maint_way_o        = maint_way_q;
  assign maint_addr_o       = maint_addr_q;

  // INCARNATION TABLE
  // NI-out owns the read port when it reads; an APB read of INC_TABLE_DATA waits for a free cycle.
  logic                    inc_apb_issue;
  logic                    inc_read_enable;
  logic [       TileW-1:0] inc_read_addr;
  logic                    inc_write;
  logic                    inc_bypass_q;
  logic [IncarnationW-1:0] inc_bypass_data_q;

  assign inc_apb_issue   = psel && inc_data_read && !inc_read_i && !inc_data_q;
  assign inc_read_enable = inc_read_i || inc_apb_issue;
  assign inc_read_addr   = inc_read_i ? inc_read_tile_i : inc_index_q;
  assign inc_write       = write_to(RegIncTableData) && pstrb[0];

  scn_ram_1r1w #(
      .Depth(NumTiles),
      .Width(IncarnationW)
  ) u_inc_table (
      .clk_i  (clk_i),
      .re_i   (inc_read_enable),
      .raddr_i(inc_read_addr),
      .rdata_o(inc_ram_data),
      .we_i   (inc_write),
      .waddr_i(inc_index_q),
      .wdata_i(pwdata[IncarnationW-1:0])
  );

  // The RAM returns the old word on a same-cycle write, so NI-out takes the new one here.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inc_data_q        <= 1'b0;
      inc_bypass_q      <= 1'b0;
      inc_bypass_data_q <= '0;
    end else begin
      inc_data_q        <= inc_apb_issue;
      inc_bypass_q      <= inc_read_i && inc_write && (inc_read_tile_i == inc_index_q);
      inc_bypass_data_q <= pwdata[IncarnationW-1:0];
    end
  end

  // The table RAM is not reset, so a flop per entry says which entries hold a written value.
  logic [NumTiles-1:0] inc_written_q;
  logic                inc_read_written_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inc_written_q      <= '0;
      inc_read_written_q <= 1'b0;
    end else begin
      if (inc_write) begin
        inc_written_q[inc_index_q] <= 1'b1;
      end
      if (inc_read_enable) begin
        inc_read_written_q <= inc_written_q[inc_read_addr];
      end
    end
  end

  assign inc_table_data  = inc_read_written_q ? inc_ram_data : '0;
  assign inc_read_data_o = inc_bypass_q ? inc_bypass_data_q : inc_table_data;

  // Queue stamps read copies of the table of their own, so they never wait for NI-out or the APB.
  localparam int unsigned StampPorts = 2;
  localparam int unsigned StampFollow = 0;
  localparam int unsigned StampCore = 1;

  logic [  StampPorts-1:0] stamp_read;
  logic [       TileW-1:0] stamp_tile [StampPorts];
  logic [IncarnationW-1:0] stamp_data [StampPorts];

  assign stamp_read[StampFollow] = inc_follow_read_i;
  assign stamp_tile[StampFollow] = inc_follow_tile_i;
  assign stamp_read[StampCore]   = inc_core_read_i;
  assign stamp_tile[StampCore]   = inc_core_tile_i;

  for (genvar copy = 0; copy < StampPorts; copy++) begin : g_stamp_table
    logic [IncarnationW-1:0] ram_data;
    logic                    written_q;
    logic                    bypass_q;

    scn_ram_1r1w #(
        .Depth(NumTiles),
        .Width(IncarnationW)
    ) u_table (
        .clk_i  (clk_i),
        .re_i   (stamp_read[copy]),
        .raddr_i(stamp_tile[copy]),
        .rdata_o(ram_data),
        .we_i   (inc_write),
        .waddr_i(inc_index_q),
        .wdata_i(pwdata[IncarnationW-1:0])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        written_q <= 1'b0;
        bypass_q  <= 1'b0;
      end else if (stamp_read[copy]) begin
        written_q <= inc_written_q[stamp_tile[copy]];
        bypass_q  <= inc_write && (stamp_tile[copy] == inc_index_q);
      end
    end

    always_comb begin
      stamp_data[copy] = written_q ? ram_data : '0;
      if (bypass_q) begin
        stamp_data[copy] = inc_bypass_data_q;
      end
    end
  end

  assign inc_follow_data_o       = stamp_data[StampFollow];
  assign inc_core_data_o         = stamp_data[StampCore];

  // OUTPUTS
  assign irq_o                   = interrupt && irq_enable_q;
  assign config_o.incarnation    = incarnation_q;
  assign config_o.remote_timeout = remote_timeout_q;
  assign config_o.memory_tile    = memory_tile_q;

endmodule
