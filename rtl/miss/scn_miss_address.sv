// One address channel of the memory port: miss unit and DRAM bursts in round robin, one register stage.
module scn_miss_address
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               miss_valid_i,
    output logic               miss_ready_o,
    input  logic [  MshrW-1:0] miss_id_i,
    input  logic [ PaddrW-1:0] miss_addr_i,
    input  logic [AxiLenW-1:0] miss_len_i,
    input  logic               miss_cached_i,

    input  logic               dma_valid_i,
    output logic               dma_ready_o,
    input  logic [DmaTagW-1:0] dma_tag_i,
    input  logic [ PaddrW-1:0] dma_addr_i,
    input  logic [AxiLenW-1:0] dma_len_i,

    output logic               valid_o,
    input  logic               ready_i,
    output logic [ MemIdW-1:0] id_o,
    output logic [ PaddrW-1:0] addr_o,
    output logic [AxiLenW-1:0] len_o,
    output logic               cached_o
);

  logic valid_q;
  logic dma_last_q;
  logic load;
  logic pick_dma;

  assign load = !valid_q || ready_i;
  assign pick_dma = dma_valid_i && (!miss_valid_i || !dma_last_q);
  assign miss_ready_o = load && !pick_dma;
  assign dma_ready_o = load && pick_dma;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      dma_last_q <= 1'b0;
    end else if (load) begin
      valid_q <= miss_valid_i || dma_valid_i;
      if (miss_valid_i || dma_valid_i) begin
        dma_last_q <= pick_dma;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      if (pick_dma) begin
        id_o     <= {1'b1, dma_tag_i};
        addr_o   <= dma_addr_i;
        len_o    <= dma_len_i;
        cached_o <= 1'b1;
      end else begin
        id_o     <= {1'b0, miss_id_i};
        addr_o   <= miss_addr_i;
        len_o    <= miss_len_i;
        cached_o <= miss_cached_i;
      end
    end
  end

  // Nothing is offered in reset, whatever the register holds before its first edge
  assign valid_o = valid_q && rst_ni;

endmodule
