// APB4 registers of the memory tile: control, geometry, timeouts, caching tiles, counters and error log.
module scn_home_csr
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [  ApbAddrW-1:0] apb_paddr,
    input  logic [  ApbDataW-1:0] apb_pwdata,
    input  logic [ApbDataW/8-1:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is open to every protection type, so PPROT is not decoded.
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  ApbDataW-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // TILE
    input logic [TileW-1:0] tile_id_i,
    input logic             init_done_i,
    input logic             idle_i,       // no entry or slot in use, no access outstanding

    // EVENTS AND ERRORS
    input  home_counts_t       counts_i,
           scn_home_err_if.log err_reports[HomeErrReporters],
    output logic               irq_o,

    output home_config_t config_o
);

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned ErrCountW = 16;
  localparam int unsigned Counters = 8;
  localparam int unsigned ClassWordW = $clog2(ErrClassStride);
  localparam int unsigned ClassIndexW = 4;
  localparam int unsigned TableIndexW = $clog2(CachingTiles);

  // Field positions
  localparam int unsigned ControlEnable = 0;
  localparam int unsigned ControlRecovery = 1;
  localparam int unsigned GeometryCountLsb = 8;
  localparam int unsigned GeometryIndexLsb = 16;
  localparam int unsigned TableValid = 31;
  localparam int unsigned SizesSetsLsb = 8;
  localparam int unsigned SizesWaysLsb = 12;
  localparam int unsigned SizesTilesLsb = 16;
  localparam int unsigned SourceTileLsb = 4;

  // Counter order from COUNT_GETS upwards
  localparam int unsigned CountGets = 0;
  localparam int unsigned CountGetm = 1;
  localparam int unsigned CountPutm = 2;
  localparam int unsigned CountPutmStale = 3;
  localparam int unsigned CountProbes = 4;
  localparam int unsigned CountEvictions = 5;
  localparam int unsigned CountReads = 6;
  localparam int unsigned CountWrites = 7;

  // APB PHASES
  logic                access;
  logic                transfer;
  logic                write_accept;
  logic                unmapped;
  logic                read_only;
  logic                refused;
  logic                refused_q;
  logic                decided_q;
  logic [ApbDataW-1:0] read_value;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] merged;

  // No transfer completes in reset or during the initialisation walk. The rules that refuse a write
  // are taken in the cycle before its access phase, from the same address and data, as only APB writes
  // change the registers they read.
  assign access       = apb_psel && apb_penable;
  assign apb_pready   = rst_ni && init_done_i && decided_q;
  assign transfer     = access && apb_pready;
  assign apb_pslverr  = transfer && (unmapped || (apb_pwrite && (read_only || refused_q)));
  assign write_accept = transfer && apb_pwrite && !unmapped && !read_only && !refused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
      decided_q <= 1'b0;
    end else begin
      refused_q <= refused;
      decided_q <= apb_psel;
    end
  end
  assign apb_prdata = (access && !apb_pwrite) ? read_value : '0;

  always_comb begin
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      byte_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (apb_pwdata & byte_mask);

  // STORAGE
  logic                                      enable_q;
  logic                                      recovery_q;
  logic      [         TileW-1:0]            first_tile_q;
  logic      [               1:0]            count_log2_q;
  logic      [  MaxCountLog2-1:0]            index_q;
  logic      [              31:0]            probe_timeout_q;
  logic      [              31:0]            unblock_timeout_q;
  logic      [  CachingTiles-1:0]            tile_valid_q;
  logic      [  CachingTiles-1:0][TileW-1:0] tile_number_q;
  logic      [HomeErrClasses-1:0]            err_irq_enable_q;
  logic      [  IncarnationW-1:0]            incarnation_q;
  logic                                      irq_enable_q;
  logic      [      Counters-1:0][     31:0] count_q;

  // ERROR LOG
  logic      [HomeErrClasses-1:0]            status_clear;
  logic      [HomeErrClasses-1:0]            count_clear;
  logic      [HomeErrClasses-1:0]            err_status;
  logic      [     ErrCountW-1:0]            err_count         [HomeErrClasses];
  logic      [        PaddrW-1:0]            err_addr          [HomeErrClasses];
  logic      [         TileW-1:0]            err_tile          [HomeErrClasses];
  logic      [       DomainW-1:0]            err_domain        [HomeErrClasses];
  logic                                      first_valid;
  home_err_e                                 first_class;

  scn_home_err_log #(
      .CountW(ErrCountW)
  ) u_err_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reports       (err_reports),
      .status_clear_i(status_clear),
      .count_clear_i (count_clear),
      .status_o      (err_status),
      .count_o       (err_count),
      .addr_o        (err_addr),
      .tile_o        (err_tile),
      .domain_o      (err_domain),
      .first_valid_o (first_valid),
      .first_class_o (first_class)
  );

  // ADDRESS DECODE
  logic                   class_window;
  logic [ClassIndexW-1:0] class_index;
  logic [            1:0] class_word;
  logic                   class_known;
  logic                   table_window;
  logic [TableIndexW-1:0] table_index;
  logic                   count_window;
  logic [            2:0] count_index;
  logic [   ApbAddrW-1:0] count_offset;

  assign class_window = apb_paddr[ApbAddrW-1:ClassIndexW+ClassWordW]
      == HomeRegErrClassBase[ApbAddrW-1:ClassIndexW+ClassWordW];
  assign class_index = apb_paddr[ClassWordW+:ClassIndexW];
  assign class_word = apb_paddr[2+:2];
  assign class_known = class_window && (32'(class_index) < HomeErrClasses)
      && (apb_paddr[1:0] == 2'd0);

  assign table_window = (apb_paddr[ApbAddrW-1:TableIndexW+2]
      == HomeRegCachingTileBase[ApbAddrW-1:TableIndexW+2]) && (apb_paddr[1:0] == 2'd0);
  assign table_index = apb_paddr[2+:TableIndexW];

  assign count_offset = apb_paddr - HomeRegCountBase;
  assign count_window = (apb_paddr >= HomeRegCountBase)
      && (count_offset < ApbAddrW'(4 * Counters)) && (apb_paddr[1:0] == 2'd0);
  assign count_index = count_offset[2+:3];

  // READ MUX
  logic interrupt;

  assign interrupt = |(err_status & err_irq_enable_q);

  always_comb begin
    read_value = '0;
    unmapped   = 1'b0;
    read_only  = 1'b0;
    if (class_known) begin
      read_only = class_word != 2'd0;
      unique case (class_word)
        2'd0: read_value[ErrCountW-1:0] = err_count[class_index];
        2'd1: read_value = err_addr[class_index][31:0];
        2'd2: read_value[PaddrW-33:0] = err_addr[class_index][PaddrW-1:32];
        default: begin
          read_value[SourceTileLsb+:TileW] = err_tile[class_index];
          read_value[DomainW-1:0] = err_domain[class_index];
        end
      endcase
    end else if (table_window) begin
      read_value[TileW-1:0]  = tile_number_q[table_index];
      read_value[TableValid] = tile_valid_q[table_index];
    end else if (count_window) begin
      read_value = count_q[count_index];
    end else begin
      unique case (apb_paddr)
        HomeRegId: begin
          read_value = HomeIdValue;
          read_only  = 1'b1;
        end
        HomeRegTile: begin
          read_value[TileW-1:0] = tile_id_i;
          read_only = 1'b1;
        end
        HomeRegStatus: begin
          read_value[0] = init_done_i;
          read_value[1] = idle_i;
          read_only     = 1'b1;
        end
        HomeRegSizes: begin
          read_value[7:0] = 8'(HomeEntries);
          read_value[SizesSetsLsb+:4] = 4'(DirSetW);
          read_value[SizesWaysLsb+:4] = 4'(DirWays);
          read_value[SizesTilesLsb+:5] = 5'(CachingTiles);
          read_only = 1'b1;
        end
        HomeRegControl: begin
          read_value[ControlEnable]   = enable_q;
          read_value[ControlRecovery] = recovery_q;
        end
        HomeRegGeometry: begin
          read_value[TileW-1:0] = first_tile_q;
          read_value[GeometryCountLsb+:2] = count_log2_q;
          read_value[GeometryIndexLsb+:MaxCountLog2] = index_q;
        end
        HomeRegProbeTimeout:   read_value = probe_timeout_q;
        HomeRegUnblockTimeout: read_value = unblock_timeout_q;
        HomeRegErrStatus:      read_value[HomeErrClasses-1:0] = err_status;
        HomeRegErrIrqEnable:   read_value[HomeErrClasses-1:0] = err_irq_enable_q;
        HomeRegErrFirstClass: begin
          read_value[31]  = first_valid;
          read_value[3:0] = first_class;
          read_only       = 1'b1;
        end
        HomeRegIncarnation:    read_value[IncarnationW-1:0] = incarnation_q;
        HomeRegIrqStatus: begin
          read_value[0] = interrupt;
          read_only     = 1'b1;
        end
        HomeRegIrqEnable:      read_value[0] = irq_enable_q;
        default:               unmapped = 1'b1;
      endcase
    end
  end

  // WRITE RULES
  // The values a write would leave, for the rules that refuse it.
  logic                    control_enable;
  logic                    control_recovery;
  logic [       TileW-1:0] geometry_first;
  logic [             1:0] geometry_count;
  logic [MaxCountLog2-1:0] geometry_index;
  logic [       TileW-1:0] geometry_self;
  logic                    normal_mode;
  logic                    table_duplicate;

  assign control_enable = merged[ControlEnable];
  assign control_recovery = recovery_q && merged[ControlRecovery];
  assign geometry_first = merged[TileW-1:0];
  assign geometry_count = merged[GeometryCountLsb+:2];
  assign geometry_index = merged[GeometryIndexLsb+:MaxCountLog2];
  assign geometry_self = geometry_first + TileW'(geometry_index);
  assign normal_mode = enable_q && !recovery_q;

  always_comb begin
    table_duplicate = 1'b0;
    for (int unsigned entry = 0; entry < CachingTiles; entry++) begin
      if ((entry != 32'(table_index)) && tile_valid_q[entry]
          && (tile_number_q[entry] == merged[TileW-1:0])) begin
        table_duplicate = merged[TableValid];
      end
    end
  end

  always_comb begin
    refused = 1'b0;
    if (table_window) begin
      refused = (tile_valid_q[table_index] && !recovery_q) || table_duplicate;
    end else if (!class_known && !count_window) begin
      unique case (apb_paddr)
        HomeRegControl: begin
          refused = control_enable && !control_recovery
              && ((probe_timeout_q == '0) || (unblock_timeout_q == '0));
        end
        HomeRegGeometry: begin
          refused = enable_q || (32'(geometry_index) >= (32'd1 << geometry_count))
              || (geometry_self != tile_id_i);
        end
        HomeRegProbeTimeout, HomeRegUnblockTimeout: begin
          refused = normal_mode && (merged == '0);
        end
        default: refused = 1'b0;
      endcase
    end
  end

  // WRITE DECODE
  function automatic logic write_to(logic [ApbAddrW-1:0] offset);
    return write_accept && (apb_paddr == offset);
  endfunction

  logic table_write;
  logic count_write;

  assign table_write = write_accept && table_window;
  assign count_write = write_accept && count_window && (apb_pstrb != '0);

  always_comb begin
    status_clear = '0;
    count_clear  = '0;
    if (write_to(HomeRegErrStatus)) begin
      status_clear = apb_pwdata[HomeErrClasses-1:0] & byte_mask[HomeErrClasses-1:0];
    end
    if (write_accept && class_known && (class_word == 2'd0) && (apb_pstrb != '0)) begin
      count_clear[class_index] = 1'b1;
    end
  end

  // REGISTERS
  // The geometry leaves reset naming a single memory tile at this tile's number.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q          <= 1'b0;
      recovery_q        <= 1'b1;
      first_tile_q      <= tile_id_i;
      count_log2_q      <= '0;
      index_q           <= '0;
      probe_timeout_q   <= '0;
      unblock_timeout_q <= '0;
      tile_valid_q      <= '0;
      tile_number_q     <= '0;
      err_irq_enable_q  <= '0;
      incarnation_q     <= '0;
      irq_enable_q      <= 1'b0;
    end else begin
      if (write_to(HomeRegControl)) begin
        enable_q   <= control_enable;
        recovery_q <= control_recovery;
      end
      if (write_to(HomeRegGeometry)) begin
        first_tile_q <= geometry_first;
        count_log2_q <= geometry_count;
        index_q      <= geometry_index;
      end
      if (write_to(HomeRegProbeTimeout)) begin
        probe_timeout_q <= merged;
      end
      if (write_to(HomeRegUnblockTimeout)) begin
        unblock_timeout_q <= merged;
      end
      if (table_write) begin
        tile_valid_q[table_index]  <= merged[TableValid];
        tile_number_q[table_index] <= merged[TileW-1:0];
      end
      if (write_to(HomeRegErrIrqEnable)) begin
        err_irq_enable_q <= merged[HomeErrClasses-1:0];
      end
      if (write_to(HomeRegIncarnation)) begin
        incarnation_q <= merged[IncarnationW-1:0];
      end
      if (write_to(HomeRegIrqEnable)) begin
        irq_enable_q <= merged[0];
      end
    end
  end

  // COUNTERS
  // A clearing write wins over an event of the same cycle, which the counter then misses.
  logic [Counters-1:0] count_event;

  assign count_event[CountGets]      = counts_i.gets;
  assign count_event[CountGetm]      = counts_i.getm;
  assign count_event[CountPutm]      = counts_i.putm;
  assign count_event[CountPutmStale] = counts_i.putm_stale;
  assign count_event[CountProbes]    = counts_i.probe;
  assign count_event[CountEvictions] = counts_i.eviction;
  assign count_event[CountReads]     = counts_i.read;
  assign count_event[CountWrites]    = counts_i.write;

  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if (count_write && (count_index == 3'(counter))) begin
        count_q[counter] <= '0;
      end else if (count_event[counter] && (count_q[counter] != '1)) begin
        count_q[counter] <= count_q[counter] + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign irq_o                    = rst_ni && init_done_i && interrupt && irq_enable_q;
  assign config_o.enable          = enable_q;
  assign config_o.recovery        = recovery_q;
  assign config_o.first_tile      = first_tile_q;
  assign config_o.count_log2      = count_log2_q;
  assign config_o.index           = index_q;
  assign config_o.probe_timeout   = probe_timeout_q;
  assign config_o.unblock_timeout = unblock_timeout_q;
  assign config_o.incarnation     = incarnation_q;
  assign config_o.tile_valid      = tile_valid_q;
  assign config_o.tile_number     = tile_number_q;

endmodule
