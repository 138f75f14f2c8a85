[tasks]
edges
sent
drain
modes

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
# kz_sync_meta.sv replaces kz_sync.sv, so a synchronizer bit may resolve a
# clk_i or WRCK edge late
read_verilog -formal kz_formal_clocks.v kz_sync_meta_step.v
modes: read_verilog -formal kz_formal_clock_stop.v kz_formal_past.v
~modes: read_slang -D FORMAL --top kz_wsp_reset_formal kz_pkg.sv kz_sync_meta.sv kz_rst_sync.sv kz_crossing_rst_sync.sv kz_handshake.sv kz_wsp_cmd.sv kz_wsp_view.sv kz_wsp_prefetch.sv kz_wsp_reset_formal.sv
~modes: prep -top kz_wsp_reset_formal
modes: read_slang -D FORMAL --top kz_wsp_reset_wbr_formal kz_pkg.sv kz_sync_meta.sv kz_rst_sync.sv kz_crossing_rst_sync.sv kz_clk_mux.sv kz_wsp_wbr.sv kz_wsp_reset_wbr_formal.sv
modes: prep -top kz_wsp_reset_wbr_formal

# Each task keeps its own assertions and those of the RTL it covers
edges: chformal -assert -remove c:* c:a_edge_* %d
sent: chformal -assert -remove c:* c:a_cmd_outstanding c:a_cmd_sent c:a_select_outstanding c:a_select_sent c:u_cmd.* c:u_view.* %u %u %u %u %u %d
drain: chformal -assert -remove c:* c:a_pop_* c:u_prefetch.* %u %d


[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_rst_sync.sv
../../rtl/common/kz_crossing_rst_sync.sv
../../rtl/common/kz_handshake.sv
../../rtl/common/kz_clk_mux.sv
../../rtl/wsp/kz_wsp_cmd.sv
../../rtl/wsp/kz_wsp_view.sv
../../rtl/wsp/kz_wsp_prefetch.sv
../../rtl/wsp/kz_wsp_wbr.sv
kz_sync_meta.sv
kz_sync_meta_step.v
kz_wsp_reset_formal.sv
kz_wsp_reset_wbr_formal.sv
kz_formal_clocks.v
kz_formal_clock_stop.v
kz_formal_past.v
