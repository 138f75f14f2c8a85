[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
# kz_sync_meta.sv replaces kz_sync.sv, so a synchronizer bit may resolve a
# clk0 or clk1 edge late
read_verilog -formal kz_formal_clocks.v kz_formal_clock_stop.v kz_formal_past.v kz_sync_meta_step.v
read_slang -D FORMAL --top kz_clk_mux_formal kz_sync_meta.sv kz_clk_mux.sv kz_clk_mux_formal.sv
prep -top kz_clk_mux_formal

[files]
../../rtl/common/kz_assert.svh
../../rtl/common/kz_clk_mux.sv
kz_sync_meta.sv
kz_sync_meta_step.v
kz_formal_clocks.v
kz_formal_clock_stop.v
kz_formal_past.v
kz_clk_mux_formal.sv
