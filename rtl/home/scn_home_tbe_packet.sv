// The entries of each READ or WRITE packet seen together from its first entry, and their release.
module scn_home_tbe_packet
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic [HomeEntries-1:0] in_use_i,
    input logic [EntryW-1:0] first_i[HomeEntries],  // the packet's first entry
    input logic [HomeEntries-1:0] is_head_i,
    input logic [HomeEntries-1:0] done_i,  // ended, or refused
    input logic [HomeEntries-1:0] decided_i,
    input logic [HomeEntries-1:0] data_in_i,  // a READ line's data is in its rows
    input logic [HomeEntries-1:0] written_i,
    input logic [HomeEntries-1:0] needs_read_i,
    input logic [HomeEntries-1:0] bad_i,
    input logic [HomeEntries-1:0] write_error_i,
    input logic [HomeEntries-1:0] owes_reply_i,
    input logic [HomeEntries-1:0] reply_sent_i,
    input logic [HomeEntries-1:0] waits_data_i,  // a PUTM or WRITE taken whose flits are not all in

    output logic [HomeEntries-1:0][HomeEntries-1:0] member_o,
    output logic [HomeEntries-1:0]                  all_decided_o,
    output logic [HomeEntries-1:0]                  all_data_in_o,
    output logic [HomeEntries-1:0]                  all_written_o,
    output logic [HomeEntries-1:0]                  any_needs_read_o,
    output logic [HomeEntries-1:0]                  any_bad_o,
    output logic [HomeEntries-1:0]                  any_write_error_o,
    output logic [HomeEntries-1:0]                  release_o
);

  logic [HomeEntries-1:0] all_done;
  logic [HomeEntries-1:0] release_head;

  always_comb begin
    for (int unsigned head = 0; head < HomeEntries; head++) begin
      for (int unsigned entry = 0; entry < HomeEntries; entry++) begin
        member_o[head][entry] = in_use_i[entry] && (first_i[entry] == EntryW'(head));
      end
      all_decided_o[head]     = (member_o[head] & ~decided_i) == '0;
      all_data_in_o[head]     = (member_o[head] & ~data_in_i) == '0;
      all_written_o[head]     = (member_o[head] & ~written_i) == '0;
      all_done[head]          = (member_o[head] & ~done_i) == '0;
      any_needs_read_o[head]  = (member_o[head] & needs_read_i) != '0;
      any_bad_o[head]         = (member_o[head] & bad_i) != '0;
      any_write_error_o[head] = (member_o[head] & write_error_i) != '0;
    end
  end

  // A packet, or a refused request, frees its entries once all have ended and its reply has left.
  always_comb begin
    for (int unsigned head = 0; head < HomeEntries; head++) begin
      release_head[head] = is_head_i[head] && done_i[head] && all_done[head]
          && (!owes_reply_i[head] || reply_sent_i[head]) && !waits_data_i[head];
    end
    for (int unsigned entry = 0; entry < HomeEntries; entry++) begin
      release_o[entry] = done_i[entry] && release_head[first_i[entry]];
    end
  end

endmodule
