// Tag pipe of one bank to the miss unit: MSHR view into T2, claims out of T2.
interface scn_miss_bank_if;
  import scn_pkg::*;

  // Registered in the miss unit, so a claim is seen by the next op in T2
  mshr_view_t  [MshrsPerBank-1:0] view;
  logic                           wb_free;  // the bank's write-back line can take a dirty victim
  logic        [        TagW-1:0] wb_tag;  // line in the write-back line while it is not free
  logic        [    BankSetW-1:0] wb_set;
  logic        [        WayW-1:0] wb_way;
  logic        [     NumWays-1:0] blocked_ways;  // reconfiguration, for the set in T2, registered
  logic        [    BankSetW-1:0] blocked_set;  // set in T1, for the block decode
  logic                           claim;
  miss_claim_t                    claim_info;

  modport pipe(
      input view,
      input wb_free,
      input wb_tag,
      input wb_set,
      input wb_way,
      input blocked_ways,
      output blocked_set,
      output claim,
      output claim_info
  );
  modport miss(
      output view,
      output wb_free,
      output wb_tag,
      output wb_set,
      output wb_way,
      output blocked_ways,
      input blocked_set,
      input claim,
      input claim_info
  );
endinterface
