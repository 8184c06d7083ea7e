// Data RAM of one bank: read and correct in D1, merge or add in D2, write in D3.
module scn_data_bank
  import scn_pkg::*;
#(
    parameter bit          Spm  = 1'b0,
    parameter int unsigned Bank = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                  [TileW-1:0] tile_id_i,
           scn_data_pipe_if.data              pipe,
           scn_bank_port_if.fifo              port,
           scn_bank_event_if.data             events,
           scn_err_if.reporter                err,
           scn_scrub_if.data                  scrub,
    output logic                              ready_o
);

  localparam int unsigned WordBytes = WordW / 8;

  logic      rsp_valid_o;
  bank_rsp_t rsp_o;
  logic      rsp_pop_i;

  assign port.rsp_valid = rsp_valid_o;
  assign port.rsp = rsp_o;
  assign rsp_pop_i = port.rsp_pop;
  localparam int unsigned WordSelW = $clog2(WordsPerRow);
  localparam int unsigned ByteSelW = $clog2(WordBytes);
  localparam logic [HalfAddrW-1:0] LastHalfRow = HalfAddrW'(HalfRows - 1);

  function automatic logic dop_reads(data_op_e op);
    return op inside {DopRead, DopMerge, DopAdd, DopCommand};
  endfunction

  function automatic logic dop_writes(data_op_e op);
    return op inside {DopMerge, DopWrite, DopAdd, DopCommand, DopZero};
  endfunction

  // Younger op reads the half row that the older op writes
  function automatic logic dop_forwards(data_op_e older_op, logic [HalfAddrW-1:0] older_addr,
                                        logic older_row, data_op_e younger_op,
                                        logic [HalfAddrW-1:0] younger_addr, logic younger_row);
    return dop_writes(older_op) && dop_reads(younger_op) && (older_addr == younger_addr) &&
        ((older_op == DopZero) || (older_row == younger_row));
  endfunction

  function automatic logic [WordsPerRow-1:0] full_words(logic [RowBytes-1:0] strb);
    logic [WordsPerRow-1:0] full;
    for (int word = 0; word < WordsPerRow; word++) begin
      full[word] = &strb[word*WordBytes+:WordBytes];
    end
    return full;
  endfunction

  function automatic logic [WordSelW-1:0] first_word(logic [WordsPerRow-1:0] words);
    logic [WordSelW-1:0] index;
    index = '0;
    for (int word = WordsPerRow - 1; word >= 0; word--) begin
      if (words[word]) begin
        index = WordSelW'(word);
      end
    end
    return index;
  endfunction

  // INITIALISATION
  // The spm build zeroes every row before the first op, so no stale check bits are ever read.
  logic                 ready_q;
  logic                 init_active;
  logic [HalfAddrW-1:0] init_addr;

  if (Spm) begin : g_zero_walk
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        init_active <= 1'b1;
        init_addr   <= '0;
        ready_q     <= 1'b0;
      end else if (init_active) begin
        init_addr <= init_addr + 1'b1;
        if (init_addr == LastHalfRow) begin
          init_active <= 1'b0;
          ready_q     <= 1'b1;
        end
      end
    end
  end else begin : g_no_walk
    assign init_active = 1'b0;
    assign init_addr   = '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= 1'b1;
      end
    end
  end

  assign ready_o = ready_q;

  // STAGE REGISTERS
  logic                            d1_valid;
  logic                            d1_scrub;
  data_op_t                        d1_op;
  tag_payload_t                    d1_meta;
  logic                            d1_from_d2;
  logic                            d1_from_d3;

  logic                            d2_valid;
  logic                            d2_scrub;
  logic                            d2_repair;
  data_op_e                        d2_kind;
  logic         [   HalfAddrW-1:0] d2_half_addr;
  logic                            d2_row;
  logic         [    RowBytes-1:0] d2_strb;
  logic         [        RowW-1:0] d2_data;
  logic         [CounterSlotW-1:0] d2_slot;
  logic         [     DomainW-1:0] d2_owner;
  logic         [        RowW-1:0] d2_old_data;
  logic         [ WordsPerRow-1:0] d2_old_poison;

  logic                            d3_valid;
  logic                            d3_zero;
  logic                            d3_row;
  logic         [   HalfAddrW-1:0] d3_half_addr;
  logic         [    RowCodeW-1:0] d3_code;
  logic         [ WordsPerRow-1:0] d3_poison;
  logic         [        RowW-1:0] d3_data;

  logic         [        RowW-1:0] d2_new_data;
  logic         [ WordsPerRow-1:0] d2_new_poison;

  assign d3_data = d3_code[RowW-1:0];

  // DATA RAM HALVES
  // The crossbar slot rule keeps a T2 read off the half that D3 writes, so write wins only in a broken schedule.
  logic [RowCodeW-1:0] ram_rdata[RowsPerLine];
  logic [RowsPerLine-1:0] ram_read;
  logic [RowsPerLine-1:0] ram_write;

  for (genvar half = 0; half < RowsPerLine; half++) begin : g_half
    logic [HalfAddrW-1:0] addr;
    logic [ RowCodeW-1:0] wdata;

    assign ram_read[half]  = pipe.valid && dop_reads(pipe.op.op) && (pipe.op.row == 1'(half));
    assign ram_write[half] = init_active || (d3_valid && (d3_zero || (d3_row == 1'(half))));

    always_comb begin
      if (init_active) begin
        addr  = init_addr;
        wdata = '0;
      end else if (ram_write[half]) begin
        addr  = d3_half_addr;
        wdata = d3_code;
      end else begin
        addr  = pipe.op.half_addr;
        wdata = d3_code;
      end
    end

    scn_ram_1p #(
        .Depth(HalfRows),
        .Width(RowCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_read[half] || ram_write[half]),
        .we_i   (ram_write[half]),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(ram_rdata[half])
    );
  end

  // T2 TO D1
  // Forwarding matches are taken against the ops that will sit in D2 and D3 next cycle. A scrub
  // check counts as a write here even when it writes nothing, because its row then equals the RAM's.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d1_valid   <= 1'b0;
      d1_scrub   <= 1'b0;
      d1_from_d2 <= 1'b0;
      d1_from_d3 <= 1'b0;
    end else begin
      d1_valid <= pipe.valid;
      d1_scrub <= pipe.valid && pipe.scrub;
      d1_from_d2 <= pipe.valid && d1_valid && dop_forwards(
          d1_op.op, d1_op.half_addr, d1_op.row, pipe.op.op, pipe.op.half_addr, pipe.op.row
      );
      d1_from_d3 <= pipe.valid && d2_valid && dop_forwards(
          d2_kind, d2_half_addr, d2_row, pipe.op.op, pipe.op.half_addr, pipe.op.row
      );
    end
  end

  always_ff @(posedge clk_i) begin
    d1_op   <= pipe.op;
    d1_meta <= pipe.meta;
  end

  // D1 CORRECTION
  logic [       RowW-1:0] ram_data;
  logic [WordsPerRow-1:0] ram_corrected;
  logic [WordsPerRow-1:0] ram_uncorrectable;
  logic [       RowW-1:0] old_data;
  logic [WordsPerRow-1:0] old_poison;
  logic                   ram_used;
  logic [WordsPerRow-1:0] found_corrected;
  logic [WordsPerRow-1:0] found_uncorrectable;
  logic [WordsPerRow-1:0] overwritten;
  logic                   ecc_failed;

  scn_row_decode u_decode (
      .code_i         (ram_rdata[d1_op.row]),
      .data_o         (ram_data),
      .corrected_o    (ram_corrected),
      .uncorrectable_o(ram_uncorrectable)
  );

  always_comb begin
    if (d1_from_d2) begin
      old_data   = d2_new_data;
      old_poison = d2_new_poison;
    end else if (d1_from_d3) begin
      old_data   = d3_data;
      old_poison = d3_poison;
    end else begin
      old_data   = ram_data;
      old_poison = ram_uncorrectable;
    end
  end

  assign ram_used = d1_valid && dop_reads(d1_op.op) && !d1_from_d2 && !d1_from_d3;
  assign found_corrected = ram_used ? ram_corrected : '0;
  assign found_uncorrectable = ram_used ? ram_uncorrectable : '0;

  // A merge that rewrites all eight bytes of a poisoned word clears it, so that word costs no error.
  // An add rewrites the words other than the value word like a merge.
  always_comb begin
    overwritten = '0;
    if (d1_op.op inside {DopMerge, DopCommand}) begin
      overwritten = full_words(d1_op.strb);
    end else if (d1_op.op == DopAdd) begin
      overwritten = full_words(d1_op.strb) & ~(WordsPerRow'(1) << CounterValueWord);
    end
  end
  assign ecc_failed = d1_valid && dop_reads(d1_op.op) && |(old_poison & ~overwritten);

  // D1 RESPONSE
  // A scrub check answers nothing, so it took no output credit.
  bank_rsp_t response;
  logic      fifo_push;
  logic      fifo_full;

  assign fifo_push = d1_valid && !d1_scrub;

  always_comb begin
    response.requester = d1_op.requester;
    response.rtag = d1_op.rtag;
    response.resp = (ecc_failed && (d1_op.resp == BrspOkay)) ? BrspEcc : d1_op.resp;
    response.poison = (ecc_failed && (d1_op.resp == BrspOkay)) ? (old_poison & ~overwritten) : '0;
    case (d1_op.op)
      DopRead: response.data = old_data;
      DopMeta: response.data = {WordsPerRow{WordW'(d1_meta)}};
      default: response.data = '0;
    endcase
  end

  scn_bank_fifo #(
      .Depth(BankFifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .data_i (response),
      .valid_o(rsp_valid_o),
      .data_o (rsp_o),
      .pop_i  (rsp_pop_i),
      .full_o (fifo_full)
  );

  // D1 ERROR REPORT
  logic                       err_valid_q;
  logic                       err_scrub_q;
  err_report_t                err_report_q;
  logic        [WordSelW-1:0] err_word;
  logic        [    SetW-1:0] err_set;
  logic        [    WayW-1:0] err_way;

  assign err_word = first_word((|found_uncorrectable) ? found_uncorrectable : found_corrected);
  assign err_set  = {d1_op.half_addr[HalfAddrW-1:WayW], BankW'(Bank)};
  assign err_way  = d1_op.half_addr[WayW-1:0];

  // The address names the RAM location as {way, set, row, word, byte} of the way-major array.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_scrub_q <= 1'b0;
    end else begin
      err_valid_q <= |(found_corrected | found_uncorrectable);
      err_scrub_q <= d1_scrub;
    end
  end

  // A packet's op names its source tile, every other op the own tile. The domain is the access's, which
  // differs from the region owner for a privileged core access.
  logic [TileW-1:0] err_tile;

  assign err_tile = (d1_op.requester == ReqNiIn) ? d1_op.tile : tile_id_i;

  always_ff @(posedge clk_i) begin
    err_report_q.cls <= (|found_uncorrectable) ? ErrEccUncorrected : ErrEccCorrected;
    err_report_q.addr <= PaddrW'({err_way, err_set, d1_op.row, err_word, ByteSelW'(0)});
    err_report_q.source <= d1_scrub ? ScrubSource : report_source(
        d1_op.requester, err_tile, d1_op.domain
    );
  end

  assign err.valid = err_valid_q;
  assign err.report = err_report_q;

  assign scrub.data_corrected = err_valid_q && err_scrub_q && (err_report_q.cls == ErrEccCorrected);
  assign scrub.data_uncorrectable = err_valid_q && err_scrub_q
      && (err_report_q.cls == ErrEccUncorrected);

  // D1 TO D2
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d2_valid  <= 1'b0;
      d2_scrub  <= 1'b0;
      d2_repair <= 1'b0;
    end else begin
      d2_valid  <= d1_valid;
      d2_scrub  <= d1_scrub;
      d2_repair <= |found_corrected;
    end
  end

  always_ff @(posedge clk_i) begin
    d2_kind       <= d1_op.op;
    d2_half_addr  <= d1_op.half_addr;
    d2_row        <= d1_op.row;
    d2_strb       <= d1_op.strb;
    d2_data       <= d1_op.data;
    d2_slot       <= d1_op.slot;
    d2_owner      <= d1_op.owner;
    d2_old_data   <= old_data;
    d2_old_poison <= old_poison;
  end

  // D2 MERGE AND ADD
  logic [WordsPerRow-1:0] d2_full;
  logic [       RowW-1:0] merged;
  logic [      WordW-1:0] old_value;
  logic [      WordW-1:0] sum;
  logic                   d2_fire;

  assign d2_full = full_words(d2_strb);

  for (genvar byte_index = 0; byte_index < RowBytes; byte_index++) begin : g_merge
    assign merged[byte_index*8+:8] = d2_strb[byte_index] ? d2_data[byte_index*8+:8]
        : d2_old_data[byte_index*8+:8];
  end

  // Two's complement add on the counter value word
  assign old_value = d2_old_data[CounterValueWord*WordW+:WordW];
  assign sum = old_value + d2_data[CounterValueWord*WordW+:WordW];

  always_comb begin
    d2_new_data   = d2_old_data;
    d2_new_poison = d2_old_poison;
    case (d2_kind)
      DopMerge, DopCommand: begin
        d2_new_data   = merged;
        d2_new_poison = d2_old_poison & ~d2_full;
      end
      DopWrite: begin
        d2_new_data   = d2_data;
        d2_new_poison = '0;
      end
      DopZero: begin
        d2_new_data   = '0;
        d2_new_poison = '0;
      end
      DopAdd: begin
        // The other words of the row merge as a plain store; a poisoned value is neither added to nor tested for zero.
        d2_new_data = merged;
        d2_new_data[CounterValueWord*WordW+:WordW] = d2_old_poison[CounterValueWord] ? old_value : sum;
        d2_new_poison = d2_old_poison & ~(d2_full & ~(WordsPerRow'(1) << CounterValueWord));
      end
      default: begin
      end
    endcase
  end

  assign d2_fire = d2_valid && (d2_kind == DopAdd) && !d2_old_poison[CounterValueWord]
      && (old_value != '0) && (sum == '0);

  // D2 ENCODE
  logic [RowCodeW-1:0] d2_code;

  scn_row_encode u_encode (
      .data_i  (d2_new_data),
      .poison_i(d2_new_poison),
      .code_o  (d2_code)
  );

  // D2 TO D3
  // A scrub check writes its row back only when it corrected a word read from the RAM. Words that
  // stay uncorrectable keep bad check bits through the encoder.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d3_valid <= 1'b0;
    end else begin
      d3_valid <= d2_valid && dop_writes(d2_kind) && (!d2_scrub || d2_repair);
    end
  end

  always_ff @(posedge clk_i) begin
    d3_zero      <= (d2_kind == DopZero);
    d3_row       <= d2_row;
    d3_half_addr <= d2_half_addr;
    d3_code      <= d2_code;
    d3_poison    <= d2_new_poison;
  end

  // EVENTS
  logic                        fire_q;
  logic     [CounterSlotW-1:0] fire_slot_q;
  logic                        command_valid_q;
  logic                        command_poison_q;
  command_t                    command_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fire_q          <= 1'b0;
      command_valid_q <= 1'b0;
    end else begin
      fire_q          <= d2_fire;
      command_valid_q <= d2_valid && (d2_kind == DopCommand);
    end
  end

  always_ff @(posedge clk_i) begin
    fire_slot_q      <= d2_slot;
    command_poison_q <= |d2_new_poison;
    command_q.owner  <= d2_owner;
    command_q.size   <= d2_new_data[CmdSizeWord*WordW+:WordW];
    command_q.source <= d2_new_data[CmdSourceWord*WordW+:WordW];
    command_q.dest   <= d2_new_data[CmdDestWord*WordW+:WordW];
    command_q.ack    <= d2_new_data[CmdAckWord*WordW+:WordW];
  end

  assign events.add_d1         = d1_valid && (d1_op.op == DopAdd);
  assign events.add_d1_slot    = d1_op.slot;
  assign events.add_d2         = d2_valid && (d2_kind == DopAdd);
  assign events.add_d2_slot    = d2_slot;
  assign events.fire           = fire_q;
  assign events.fire_slot      = fire_slot_q;
  assign events.command_valid  = command_valid_q;
  assign events.command_poison = command_poison_q;
  assign events.command        = command_q;

endmodule
