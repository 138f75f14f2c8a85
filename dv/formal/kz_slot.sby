[tasks]
mem0
mem3

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
mem0: read_slang -D FORMAL -G INDEX=0 --top kz_slot_formal --blackboxed-module kz_agen --blackboxed-module kz_collar --blackboxed-module kz_bira kz_misr_pkg.sv kz_pkg.sv kz_ram_1r1w.sv kz_pattern.sv kz_agen.sv kz_collar.sv kz_bira_sub.sv kz_bira_find.sv kz_bira_lines.sv kz_bira_spares.sv kz_bira_select.sv kz_bira.sv kz_wbr_in_cell.sv kz_wbr_out_cell.sv kz_wbr.sv kz_slot.sv kz_slot_props.sv kz_slot_formal.sv
mem3: read_slang -D FORMAL -G INDEX=3 --top kz_slot_formal --blackboxed-module kz_agen --blackboxed-module kz_collar --blackboxed-module kz_bira kz_misr_pkg.sv kz_pkg.sv kz_ram_1r1w.sv kz_pattern.sv kz_agen.sv kz_collar.sv kz_bira_sub.sv kz_bira_find.sv kz_bira_lines.sv kz_bira_spares.sv kz_bira_select.sv kz_bira.sv kz_wbr_in_cell.sv kz_wbr_out_cell.sv kz_wbr.sv kz_slot.sv kz_slot_props.sv kz_slot_formal.sv
cutpoint -blackbox
prep -top kz_slot_formal
# The port conflict check depends on kz_agen, which this proof cuts, so it
# is proven in kz_slot_ports instead
chformal -assert -remove */*.a_port_clash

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
kz_slot_props.sv
kz_slot_formal.sv
