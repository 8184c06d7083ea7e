// Address decode, region check and bank op of one core beat.
module scn_core_decode
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0,
    parameter bit MissPresent = 1'b0
) (
    input logic [TileW-1:0] tile_id_i,

    // BEAT
    input logic                write_i,
    input logic [  PaddrW-1:0] addr_i,
    input logic [         2:0] size_i,
    input logic [AxiUserW-1:0] user_i,
    input logic [RowBytes-1:0] lanes_i,
    input logic                bad_i,
    input logic [    RowW-1:0] wdata_i,
    input logic [RowBytes-1:0] wstrb_i,

    // REGION LOOKUP
    input region_hit_t lookup_result_i,  // looked up with the alias bit cleared

    // OUTCOME
    output logic                     local_o,   // bank op
    output logic                     remote_o,  // NI-out op
    output logic                     fault_o,   // answered here with SLVERR
    output logic                     log_o,     // fault goes to the error log
    output logic      [   BankW-1:0] bank_o,
    output bank_req_t                req_o,     // rtag left zero
    output logic      [RowBytes-1:0] strb_o,
    output logic      [ DomainW-1:0] domain_o
);

  localparam int unsigned AliasWordW = $clog2(WordsPerRow);
  localparam int unsigned OffsetW = PaddrW + 1;

  region_t                             region;
  logic                                privileged;
  logic                                own_window;
  logic                                remote_window;
  logic                                alias_access;
  logic                                permitted;
  logic                                kind_ok;
  logic                                alias_ok;
  logic                                dram_uncached;
  logic                                dram_remote;
  logic    [StateW+QueueSizeCodeW-1:0] alias_word;
  logic    [               StateW-1:0] new_state;
  logic    [       QueueSizeCodeW-1:0] size_code;
  logic    [              OffsetW-1:0] region_mask;
  logic    [              OffsetW-1:0] queue_end;
  logic                                queue_fits;
  logic    [               PaddrW-1:0] region_addr;

  assign region = lookup_result_i.region;

  // Base and size matching happened in the table; remote permissions are for NI-in.
  logic unused_region;
  assign unused_region = ^{lookup_result_i.index, region.base, region.remote_perm};
  assign privileged = user_i[DomainW];
  assign domain_o = user_i[DomainW-1:0];

  // ADDRESS CLASS
  assign own_window = addr_i[TileBit] && (addr_i[TileBit-1:TileLsb] == tile_id_i);
  assign remote_window = addr_i[TileBit] && !own_window;
  assign alias_access = own_window && addr_i[AliasBit];

  always_comb begin
    region_addr = addr_i;
    if (alias_access) begin
      region_addr[AliasBit] = 1'b0;
    end
  end

  // PERMISSION
  assign permitted = lookup_result_i.hit && region.valid
      && (privileged || (domain_o == region.owner))
      && (write_i ? region.local_perm.write : region.local_perm.read);

  always_comb begin
    if (own_window) begin
      kind_ok = (region.kind == KindScratchpad);
    end else if (remote_window) begin
      kind_ok = (region.kind == KindNoncacheable);
    end else if (Spm) begin
      kind_ok = (region.kind == KindCacheable) || (region.kind == KindNoncacheable);
    end else begin
      kind_ok = (region.kind == KindCacheable);
    end
  end

  // The spm build sends every DRAM beat to the memory tile as a remote op.
  assign dram_remote = Spm && !addr_i[TileBit];

  // Non-cacheable DRAM space of the cache build goes to the miss unit through its bank; without one it
  // answers SLVERR unlogged. A refused burst is a local access error there too.
  assign dram_uncached = !Spm && !addr_i[TileBit] && !bad_i && permitted
      && (region.kind == KindNoncacheable);

  // CONTROL ALIAS
  // A store that makes a queue needs a size code the head field can index, and the descriptor line and
  // its body inside the region.
  assign alias_word = wdata_i[addr_i[RowOffsetW-1:RowOffsetW-AliasWordW]*WordW+:StateW+QueueSizeCodeW];
  assign new_state = alias_word[StateW-1:0];
  assign size_code = alias_word[StateW+:QueueSizeCodeW];
  assign region_mask = (OffsetW'(1) << region.size_log2) - OffsetW'(1);
  assign queue_end = ({1'b0, region_addr} & region_mask & ~OffsetW'(LineBytes - 1))
      + OffsetW'(LineBytes) + (OffsetW'(LineBytes) << size_code);
  assign queue_fits = (queue_end <= region_mask + OffsetW'(1));

  always_comb begin
    alias_ok = (size_i == 3'd3) && (addr_i[2:0] == 3'b000);
    if (write_i && (new_state == StQueue)
        && ((size_code > QueueSizeCodeW'(QueueSizeCodeMax)) || !queue_fits)) begin
      alias_ok = 1'b0;
    end
  end

  // OUTCOME
  always_comb begin
    local_o  = 1'b0;
    remote_o = 1'b0;
    if (!bad_i && permitted && kind_ok && (!alias_access || alias_ok)) begin
      local_o  = !remote_window && !dram_remote;
      remote_o = remote_window || dram_remote;
    end
    if (dram_uncached && MissPresent) begin
      local_o = 1'b1;
    end
    fault_o = !local_o && !remote_o;
    log_o   = fault_o && !dram_uncached;
  end

  // BANK OP
  assign strb_o = write_i ? (wstrb_i & lanes_i) : lanes_i;
  assign bank_o = addr_i[BankLsb+:BankW];

  always_comb begin
    req_o = '0;
    if (alias_access) begin
      req_o.op = write_i ? BopCtrlWrite : BopCtrlRead;
    end else begin
      req_o.op = write_i ? BopWrite : BopRead;
    end
    req_o.uncached = dram_uncached;
    req_o.cached   = !addr_i[TileBit] && !dram_uncached;
    req_o.way      = region.way;
    req_o.tag      = addr_i[TileBit-1:TagLsb];
    req_o.bank_set = addr_i[SetLsb+BankW+:BankSetW];
    req_o.row      = addr_i[RowOffsetW];
    req_o.owner    = region.owner;
    req_o.domain   = domain_o;
    req_o.offset   = addr_i[RowOffsetW-1:0];
    req_o.strb     = strb_o;
    req_o.data     = wdata_i;
  end

endmodule
