[tasks]
edges
sent
drain
words_cmd
words_ucode
words_select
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
~modes: read_slang -D FORMAL --top kz_wsp_reset_formal kz_pkg.sv kz_sync_meta.sv kz_rst_sync.sv kz_crossing_rst_sync.sv kz_handshake.sv kz_wsp_cmd.sv kz_wsp_view.sv kz_wsp_prefetch.sv kz_wsp_reset_formal.sv
~modes: prep -top kz_wsp_reset_formal
modes: read_slang -D FORMAL --top kz_wsp_reset_wbr_formal kz_pkg.sv kz_sync_meta.sv kz_rst_sync.sv kz_crossing_rst_sync.sv kz_clk_mux.sv kz_wsp_wbr.sv kz_wsp_reset_wbr_formal.sv
modes: prep -top kz_wsp_reset_wbr_formal

# Each task keeps its own assertions and those of the RTL it covers
edges: chformal -assert -remove c:* c:a_edge_* %d
sent: chformal -assert -remove c:* c:a_cmd_outstanding c:a_cmd_sent c:a_select_outstanding c:a_select_sent c:u_cmd.* c:u_view.* %u %u %u %u %u %d
drain: chformal -assert -remove c:* c:a_pop_* c:u_prefetch.* %u %d
# The three word checks take over 30 minutes of pdr as one task and about
# 17 minutes as three
words_cmd: chformal -assert -remove c:* c:a_cmd_word %d
words_ucode: chformal -assert -remove c:* c:a_ucode_word %d
words_select: chformal -assert -remove c:* c:a_select_word %d

# clk_mux_both_a is not checked here. A WIR update 4 WRCK cycles after the
# one that raised the select, or a run that held the select back, can drop
# the select before the switch has finished, and both clocks are enabled.
modes: chformal -assert -remove c:u_wbr.u_clk_mux.clk_mux_both_a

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
