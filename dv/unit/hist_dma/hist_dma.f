// =============================================================================
// hist_dma.f : histogram DMA testbench file list
// =============================================================================
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_hist_dma.sv
