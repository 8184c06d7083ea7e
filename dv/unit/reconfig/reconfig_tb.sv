// Reconfiguration unit between flat register-side and bank-side ports, with a behavioural region table.
module reconfig_tb
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             table_keep, // table keeps its entries through a reset

    // COMMAND AND STATUS
    input  logic                  start_i,
    input  logic                  abort_i,
    output logic                  aborted_o,
    input  logic                  unlock_i,
    input  logic [RegionIdxW-1:0] index_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  refused_o,

    // REGISTER SIDE OF THE TABLE PORT
    input  logic                     soft_shadow_write,
    input  logic    [RegionIdxW-1:0] soft_shadow_index,
    input  region_t                  soft_shadow_entry,
    input  logic                     soft_commit,
    input  logic    [RegionIdxW-1:0] soft_commit_index,
    input  logic    [RegionIdxW-1:0] soft_read_index,
    output region_t                  soft_read_shadow,
    output region_t                  soft_read_active,

    // TABLE SIDE, observed
    output logic                     art_shadow_write,
    output logic    [RegionIdxW-1:0] art_shadow_index,
    output region_t                  art_shadow_entry,
    output logic                     art_commit,
    output logic    [RegionIdxW-1:0] art_commit_index,
    output logic    [RegionIdxW-1:0] art_read_index,
    output logic                     art_fence,
    input  logic                     art_fence_busy,
    output logic                     art_removed_valid,
    output logic    [RegionIdxW-1:0] art_removed_index,
    output region_t                  art_removed_entry,

    // BANK SIDE
    output logic                req_valid,
    input  logic                req_ready,
    output logic [   BankW-1:0] req_bank,
    output logic [         2:0] req_op,
    output logic                req_cached,
    output logic [    WayW-1:0] req_way,
    output logic [BankSetW-1:0] req_bank_set,
    output logic [         2:0] req_code,
    output logic                req_data_high_zero,
    output logic                req_rest_zero,
    output logic [ DomainW-1:0] req_owner,
    output logic [ ReqTagW-1:0] req_rtag,
    output logic [    TagW-1:0] req_tag,
    input  logic                rsp_valid,
    output logic                rsp_ready,
    input  logic [ ReqTagW-1:0] rsp_rtag,
    input  logic [         1:0] rsp_resp,
    input  logic [        31:0] rsp_junk,

    // ALLOCATION BLOCK
    output logic            block_valid_o,
    output logic [WayW-1:0] block_way_o,
    output logic [SetW-1:0] block_set_o,
    output logic [SetW-1:0] block_set_mask_o
);

  scn_art_config_if csr_config ();
  scn_art_config_if art_config ();
  scn_bank_req_if bank_req ();
  scn_bank_rsp_if bank_rsp ();

  // REGISTER SIDE
  assign csr_config.shadow_write  = soft_shadow_write;
  assign csr_config.shadow_index  = soft_shadow_index;
  assign csr_config.shadow_entry  = soft_shadow_entry;
  assign csr_config.commit        = soft_commit;
  assign csr_config.commit_index  = soft_commit_index;
  assign csr_config.read_index    = soft_read_index;
  assign soft_read_shadow         = csr_config.read_shadow;
  assign soft_read_active         = csr_config.read_active;
  assign csr_config.fence         = 1'b0;
  assign csr_config.removed_valid = 1'b0;
  assign csr_config.removed_index = '0;
  assign csr_config.removed_entry = '0;

  // TABLE
  region_t shadow[NumRegions];
  region_t active[NumRegions];

  always_ff @(posedge clk_i) begin
    if (!rst_ni && !table_keep) begin
      for (int entry = 0; entry < NumRegions; entry++) begin
        shadow[entry] <= '0;
        active[entry] <= '0;
      end
    end else if (rst_ni) begin
      if (art_config.commit) begin
        active[art_config.commit_index] <= shadow[art_config.commit_index];
      end
      if (art_config.shadow_write) begin
        shadow[art_config.shadow_index] <= art_config.shadow_entry;
      end
    end
  end

  assign art_config.read_shadow = shadow[art_config.read_index];
  assign art_config.read_active = active[art_config.read_index];

  assign art_shadow_write = art_config.shadow_write;
  assign art_shadow_index = art_config.shadow_index;
  assign art_shadow_entry = art_config.shadow_entry;
  assign art_commit = art_config.commit;
  assign art_commit_index = art_config.commit_index;
  assign art_read_index = art_config.read_index;
  assign art_fence = art_config.fence;
  assign art_config.fence_busy = art_fence_busy;
  assign art_removed_valid = art_config.removed_valid;
  assign art_removed_index = art_config.removed_index;
  assign art_removed_entry = art_config.removed_entry;

  // BANK SIDE
  assign req_valid = bank_req.valid;
  assign bank_req.ready = req_ready;
  assign req_bank = bank_req.bank;
  assign req_op = bank_req.req.op;
  assign req_cached = bank_req.req.cached;
  assign req_way = bank_req.req.way;
  assign req_bank_set = bank_req.req.bank_set;
  assign req_code = bank_req.req.data[2:0];
  assign req_data_high_zero = bank_req.req.data[RowW-1:3] == '0;
  assign req_rtag = bank_req.req.rtag;
  assign req_owner = bank_req.req.owner;
  assign req_tag = bank_req.req.tag;
  assign req_rest_zero = (bank_req.req.strb == '0) && !bank_req.req.row;

  assign bank_rsp.valid = rsp_valid;
  assign rsp_ready = bank_rsp.ready;
  assign bank_rsp.rsp.requester = ReqMiss;
  assign bank_rsp.rsp.rtag = rsp_rtag;
  assign bank_rsp.rsp.resp = bank_resp_e'(rsp_resp);
  assign bank_rsp.rsp.data = {(RowW / 32) {rsp_junk}};

  scn_reconfig u_reconfig (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_id_i       (tile_id_i),
      .start_i         (start_i),
      .abort_i         (abort_i),
      .aborted_o       (aborted_o),
      .unlock_i        (unlock_i),
      .index_i         (index_i),
      .busy_o          (busy_o),
      .done_o          (done_o),
      .refused_o       (refused_o),
      .csr_config      (csr_config.table_port),
      .art_config      (art_config.csr),
      .bank_req        (bank_req.requester),
      .bank_rsp        (bank_rsp.requester),
      .block_valid_o   (block_valid_o),
      .block_way_o     (block_way_o),
      .block_set_o     (block_set_o),
      .block_set_mask_o(block_set_mask_o)
  );

endmodule
