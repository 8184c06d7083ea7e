# Run from the repository root with eqy -f -d build/formal/m44 dv/formal/m44_equivalence.eqy. The gate
# is a copy of the module with planted fault M44 applied, written under build/formal.

[gold]
read_slang rtl/pkg/scn_pkg.sv rtl/ni/scn_ni_out_tag_fifo.sv rtl/ram/scn_ram_1r1w.sv rtl/ram/model/fakeregfile_64x64.sv rtl/ni/scn_ni_out_dma_burst.sv --top scn_ni_out_dma_burst
prep -top scn_ni_out_dma_burst
memory_map

[gate]
!mkdir -p build/formal && sed 's/heads_head_q <= heads_head_q + 1.b1;/heads_head_q <= heads_head_q - 1'"'"'b1;/' rtl/ni/scn_ni_out_dma_burst.sv > build/formal/m44_dma_burst.sv
read_slang rtl/pkg/scn_pkg.sv rtl/ni/scn_ni_out_tag_fifo.sv rtl/ram/scn_ram_1r1w.sv rtl/ram/model/fakeregfile_64x64.sv build/formal/m44_dma_burst.sv --top scn_ni_out_dma_burst
prep -top scn_ni_out_dma_burst
memory_map

[strategy simple]
use sat
depth 5
