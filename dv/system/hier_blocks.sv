// Tiles 1 to 3 are hierarchical blocks, compiled once for all instances; tile 0 stays flat so that the ECC
// tests reach its RAM models.
`verilator_config
hier_block -module "four_tile_cache_slot"
hier_block -module "scn_spm_top"
