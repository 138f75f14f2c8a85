[tasks]
cmd
ucode
select

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
# kz_sync_meta.sv replaces kz_sync.sv, so a synchronizer bit may resolve a
# clk_i or WRCK edge late
read_verilog -formal kz_formal_clocks.v kz_sync_meta_step.v
read_slang -D FORMAL --top kz_wsp_reset_formal kz_pkg.sv kz_sync_meta.sv kz_rst_sync.sv kz_crossing_rst_sync.sv kz_handshake.sv kz_wsp_cmd.sv kz_wsp_view.sv kz_wsp_prefetch.sv kz_wsp_reset_formal.sv
prep -top kz_wsp_reset_formal

# Each task keeps one word check. They take about 11 to 15 minutes each of
# pdr, so make formal leaves them to make formal-words.
cmd: chformal -assert -remove c:* c:a_cmd_word %d
ucode: chformal -assert -remove c:* c:a_ucode_word %d
select: chformal -assert -remove c:* c:a_select_word %d

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_rst_sync.sv
../../rtl/common/kz_crossing_rst_sync.sv
../../rtl/common/kz_handshake.sv
../../rtl/wsp/kz_wsp_cmd.sv
../../rtl/wsp/kz_wsp_view.sv
../../rtl/wsp/kz_wsp_prefetch.sv
kz_sync_meta.sv
kz_sync_meta_step.v
kz_wsp_reset_formal.sv
kz_formal_clocks.v
