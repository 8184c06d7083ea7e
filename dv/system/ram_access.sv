// Public RAM arrays for the four-tile builds, in a .sv file because the cocotb runner takes only HDL sources.
`verilator_config
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_256x32" -var "mem"
public_flat_rw -module "fakeregfile_64x64" -var "mem"
