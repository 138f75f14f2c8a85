[tasks]
rw2
r2w2

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
rw2: read_slang -D FORMAL --single-unit -G KIND=0 --top kz_slot_ports_formal --blackboxed-module kz_collar --blackboxed-module kz_bira kz_misr_pkg.sv kz_pkg.sv kz_rtl_assert_off.sv kz_ram_1r1w.sv kz_pattern.sv kz_agen.sv kz_collar.sv kz_bira_sub.sv kz_bira_find.sv kz_bira_lines.sv kz_bira_spares.sv kz_bira_select.sv kz_bira.sv kz_wbr_in_cell.sv kz_wbr_out_cell.sv kz_wbr.sv kz_slot.sv kz_rtl_assert_on.sv kz_slot_ports_props.sv kz_slot_ports_formal.sv
r2w2: read_slang -D FORMAL --single-unit -G KIND=1 --top kz_slot_ports_formal --blackboxed-module kz_collar --blackboxed-module kz_bira kz_misr_pkg.sv kz_pkg.sv kz_rtl_assert_off.sv kz_ram_1r1w.sv kz_pattern.sv kz_agen.sv kz_collar.sv kz_bira_sub.sv kz_bira_find.sv kz_bira_lines.sv kz_bira_spares.sv kz_bira_select.sv kz_bira.sv kz_wbr_in_cell.sv kz_wbr_out_cell.sv kz_wbr.sv kz_slot.sv kz_rtl_assert_on.sv kz_slot_ports_props.sv kz_slot_ports_formal.sv
cutpoint -blackbox
prep -top kz_slot_ports_formal

[files]
../../rtl/pkg/kz_misr_pkg.sv
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_ram_1r1w.sv
../../rtl/slot/kz_pattern.sv
../../rtl/bira/kz_bira_sub.sv
../../rtl/bira/kz_bira_find.sv
../../rtl/bira/kz_bira_lines.sv
../../rtl/bira/kz_bira_spares.sv
../../rtl/bira/kz_bira_select.sv
../../rtl/slot/kz_agen.sv
../../rtl/slot/kz_collar.sv
../../rtl/bira/kz_bira.sv
../../rtl/slot/kz_wbr_in_cell.sv
../../rtl/slot/kz_wbr_out_cell.sv
../../rtl/slot/kz_wbr.sv
../../rtl/slot/kz_slot.sv
kz_rtl_assert_off.sv
kz_rtl_assert_on.sv
kz_slot_ports_props.sv
kz_slot_ports_formal.sv
