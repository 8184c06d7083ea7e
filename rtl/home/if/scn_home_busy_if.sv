// Lines that the transaction entries name, for the packet slots' wait before DRAM.
interface scn_home_busy_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic [HomeEntries-1:0]            line_valid;
  logic [HomeEntries-1:0][LineW-1:0] line;
  logic [HomeEntries-1:0]            victim_valid;
  logic [HomeEntries-1:0][LineW-1:0] victim;

  modport entries(output line_valid, output line, output victim_valid, output victim);
  modport slots(input line_valid, input line, input victim_valid, input victim);
endinterface
