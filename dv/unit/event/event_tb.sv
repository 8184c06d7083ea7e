// Event unit with its eight bank ports and NI-out side flattened for the testbench.
module event_tb
  import scn_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [                      NumBanks-1:0] slot_claim,
    input  logic [               NumBanks*PaddrW-1:0] slot_line,
    output logic [                      NumBanks-1:0] slot_grant,
    output logic [                  CounterSlotW-1:0] slot_granted,
    output logic                                      slot_none_free,
    input  logic [                      NumBanks-1:0] slot_free,
    input  logic [         NumBanks*CounterSlotW-1:0] slot_freed,
    input  logic [                      NumBanks-1:0] slot_drop,
    output logic [                      NumBanks-1:0] slot_dropped,
    input  logic [         NumBanks*CounterSlotW-1:0] busy_slot,
    output logic [                      NumBanks-1:0] busy,
    input  logic [                      NumBanks-1:0] xfer_claim,
    output logic [                      NumBanks-1:0] xfer_grant,
    input  logic [                      NumBanks-1:0] add_d1,
    input  logic [         NumBanks*CounterSlotW-1:0] add_d1_slot,
    input  logic [                      NumBanks-1:0] add_d2,
    input  logic [         NumBanks*CounterSlotW-1:0] add_d2_slot,
    input  logic [                      NumBanks-1:0] fire,
    input  logic [         NumBanks*CounterSlotW-1:0] fire_slot,
    input  logic [                      NumBanks-1:0] command_valid,
    input  logic [                      NumBanks-1:0] command_poison,
    input  logic [     NumBanks*$bits(command_t)-1:0] command,
    output logic                                      ni_command_valid,
    output logic [              $bits(command_t)-1:0] ni_command,
    input  logic                                      xfer_available,
    output logic                                      xfer_claimed,
    input  logic                                      xfer_released,
    output logic                                      notify_valid,
    input  logic                                      notify_ready,
    output logic [                  CounterSlotW-1:0] notify_slot,
    output logic [                        PaddrW-1:0] notify_line,
    input  logic                                      notify_done,
    input  logic [                  CounterSlotW-1:0] notify_done_slot,
    input  logic [                      NumBanks-1:0] follow_claim,
    output logic [                      NumBanks-1:0] follow_grant,
    input  logic [                      NumBanks-1:0] follow_push,
    input  logic [NumBanks*$bits(queue_follow_t)-1:0] follow_record,
    input  logic [                      NumBanks-1:0] follow_release,
    input  logic [                 NumBanks*WayW-1:0] follow_query_way,
    input  logic [             NumBanks*BankSetW-1:0] follow_query_set,
    output logic [                      NumBanks-1:0] follow_pending,
    input  logic                                      engine_busy,
    input  logic [                          WayW-1:0] engine_way,
    input  logic [                          SetW-1:0] engine_set,
    input  logic                                      reserve,
    input  logic [                         BankW-1:0] reserve_bank,
    output logic                                      reserve_ready,
    output logic                                      drain_valid,
    output logic [         $bits(queue_follow_t)-1:0] drain_record,
    input  logic                                      drain_ready,
    output logic                                      err_valid,
    output logic [                               3:0] err_cls,
    output logic [                        PaddrW-1:0] err_addr
);

  localparam int unsigned CommandW = $bits(command_t);
  localparam int unsigned FollowW = $bits(queue_follow_t);

  // Simulation starts from random inputs, so the checkers stay off until the first clock edge has passed.
  logic started = 1'b0;
  logic rst_n;

  // verilator lint_off PROCASSINIT
  // The flag needs a known value before the first edge, which only a testbench may give it.
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  assign rst_n = rst_ni && started;

  scn_event_if pipes[NumBanks] ();
  scn_bank_event_if banks[NumBanks] ();
  scn_ni_command_if ni ();
  scn_queue_follow_if follow ();
  scn_err_if err ();

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign pipes[bank].slot_claim = slot_claim[bank];
    assign pipes[bank].slot_line = slot_line[bank*PaddrW+:PaddrW];
    assign pipes[bank].slot_free = slot_free[bank];
    assign pipes[bank].slot_freed = slot_freed[bank*CounterSlotW+:CounterSlotW];
    assign pipes[bank].slot_drop = slot_drop[bank];
    assign slot_dropped[bank] = pipes[bank].slot_dropped;
    assign pipes[bank].busy_slot = busy_slot[bank*CounterSlotW+:CounterSlotW];
    assign pipes[bank].xfer_claim = xfer_claim[bank];
    assign slot_grant[bank] = pipes[bank].slot_grant;
    assign busy[bank] = pipes[bank].busy;
    assign xfer_grant[bank] = pipes[bank].xfer_grant;
    assign pipes[bank].follow_claim = follow_claim[bank];
    assign pipes[bank].follow_push = follow_push[bank];
    assign pipes[bank].follow_record = queue_follow_t'(follow_record[bank*FollowW+:FollowW]);
    assign pipes[bank].follow_release = follow_release[bank];
    assign follow_grant[bank] = pipes[bank].follow_grant;
    assign pipes[bank].follow_query_way = follow_query_way[bank*WayW+:WayW];
    assign pipes[bank].follow_query_set = follow_query_set[bank*BankSetW+:BankSetW];
    assign follow_pending[bank] = pipes[bank].follow_pending;

    assign banks[bank].add_d1 = add_d1[bank];
    assign banks[bank].add_d1_slot = add_d1_slot[bank*CounterSlotW+:CounterSlotW];
    assign banks[bank].add_d2 = add_d2[bank];
    assign banks[bank].add_d2_slot = add_d2_slot[bank*CounterSlotW+:CounterSlotW];
    assign banks[bank].fire = fire[bank];
    assign banks[bank].fire_slot = fire_slot[bank*CounterSlotW+:CounterSlotW];
    assign banks[bank].command_valid = command_valid[bank];
    assign banks[bank].command_poison = command_poison[bank];
    assign banks[bank].command = command_t'(command[bank*CommandW+:CommandW]);
  end

  assign slot_granted = pipes[0].slot_granted;
  assign slot_none_free = pipes[0].slot_none_free;

  assign ni.xfer_available = xfer_available;
  assign ni.xfer_released = xfer_released;
  assign ni.notify_ready = notify_ready;
  assign ni.notify_done = notify_done;
  assign ni.notify_done_slot = notify_done_slot;

  scn_event u_event (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .pipes (pipes),
      .banks (banks),
      .ni    (ni),
      .follow(follow),
      .err   (err)
  );

  assign ni_command_valid = ni.command_valid;
  assign ni_command = ni.command;
  assign xfer_claimed = ni.xfer_claimed;
  assign notify_valid = ni.notify_valid;
  assign notify_slot = ni.notify.slot;
  assign notify_line = ni.notify.line_addr;
  assign follow.reserve = reserve;
  assign follow.reserve_bank = reserve_bank;
  assign reserve_ready = follow.reserve_ready;
  assign drain_valid = follow.valid;
  assign drain_record = follow.record;
  assign follow.ready = drain_ready;
  assign follow.engine_busy = engine_busy;
  assign follow.engine_way = engine_way;
  assign follow.engine_set = engine_set;

  assign err_valid = err.valid;
  assign err_cls = err.report.cls;
  assign err_addr = err.report.addr;

endmodule
