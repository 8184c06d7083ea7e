// Counter adds of the reply class in flight, each kept until it answers or its failure is logged.
module scn_ni_in_adds
  import scn_pkg::*;
#(
    parameter  int unsigned NumAdds = 8,
    localparam int unsigned AddW    = $clog2(NumAdds)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation when the add is taken by the bank port
    output logic               free_o,
    output logic [   AddW-1:0] pick_o,
    input  logic               take_i,
    input  logic [ PaddrW-1:0] addr_i,
    input  logic [  TileW-1:0] tile_i,
    input  logic [DomainW-1:0] domain_i,
    input  logic               epoch_i,   // region table epoch of the add's lookup

    // Bank responses of adds
    input logic                  rsp_valid_i,
    input logic       [AddW-1:0] rsp_index_i,
    input bank_resp_e            rsp_resp_i,

    // An add that found no counter
    output logic        err_valid_o,
    output err_report_t err_o,
    input  logic        err_ready_i,

    // Adds not yet answered, per epoch
    output logic [1:0] unlanded_o
);

  logic [NumAdds-1:0] busy_q;
  logic [NumAdds-1:0] failed_q;
  logic [ PaddrW-1:0] addr_q       [NumAdds];
  logic [  TileW-1:0] tile_q       [NumAdds];
  logic [DomainW-1:0] domain_q     [NumAdds];
  logic [   AddW-1:0] report_index;
  logic [NumAdds-1:0] epoch_q;

  // A failed add has been answered and only waits for its report.
  assign unlanded_o[0] = |(busy_q & ~failed_q & ~epoch_q);
  assign unlanded_o[1] = |(busy_q & ~failed_q & epoch_q);

  // LOWEST FREE AND LOWEST FAILED ENTRY
  always_comb begin
    free_o = 1'b0;
    pick_o = '0;
    err_valid_o = 1'b0;
    report_index = '0;
    for (int entry = NumAdds - 1; entry >= 0; entry--) begin
      if (!busy_q[entry]) begin
        free_o = 1'b1;
        pick_o = AddW'(entry);
      end
      if (failed_q[entry]) begin
        err_valid_o  = 1'b1;
        report_index = AddW'(entry);
      end
    end
  end

  assign err_o = '{
          cls: ErrReplyDropped,
          addr: addr_q[report_index],
          source: report_source(ReqNiIn, tile_q[report_index], domain_q[report_index])
      };

  // ENTRIES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      failed_q <= '0;
    end else begin
      for (int entry = 0; entry < NumAdds; entry++) begin
        if (take_i && (pick_o == AddW'(entry))) begin
          busy_q[entry] <= 1'b1;
        end else if (rsp_valid_i && (rsp_index_i == AddW'(entry))) begin
          if (rsp_resp_i == BrspOkay) begin
            busy_q[entry] <= 1'b0;
          end else begin
            failed_q[entry] <= 1'b1;
          end
        end else if (err_valid_o && err_ready_i && (report_index == AddW'(entry))) begin
          busy_q[entry]   <= 1'b0;
          failed_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      addr_q[pick_o]   <= addr_i;
      tile_q[pick_o]   <= tile_i;
      domain_q[pick_o] <= domain_i;
      epoch_q[pick_o]  <= epoch_i;
    end
  end

endmodule
