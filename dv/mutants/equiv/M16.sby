[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/ozp_dma_unpack.v mutant/ozp_dma_unpack_mutant.v m16_miter.sv --top m16_miter
prep -top m16_miter

[files]
rtl/ozp_defs.vh rtl/ozp_defs.vh
rtl/ozp_dma_unpack.v rtl/ozp_dma_unpack.v
mutant/ozp_dma_unpack_mutant.v mutant/ozp_dma_unpack_mutant.v
m16_miter.sv m16_miter.sv
