[tasks]
control
passes
rom_control
rom_passes

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
control: read_slang -D FORMAL --top kz_sched_formal kz_pkg.sv kz_sched_plan.sv kz_sched_status.sv kz_sched.sv kz_sched_props.sv kz_sched_formal.sv
passes: read_slang -D FORMAL --top kz_sched_formal kz_pkg.sv kz_sched_plan.sv kz_sched_status.sv kz_sched.sv kz_sched_props.sv kz_sched_formal.sv
rom_control: read_slang -D FORMAL -D KZ_SCHED_ROM --top kz_sched_formal kz_pkg.sv kz_sched_plan.sv kz_sched_status.sv kz_sched.sv kz_sched_props.sv kz_sched_formal.sv
rom_passes: read_slang -D FORMAL -D KZ_SCHED_ROM --top kz_sched_formal kz_pkg.sv kz_sched_plan.sv kz_sched_status.sv kz_sched.sv kz_sched_props.sv kz_sched_formal.sv
prep -top kz_sched_formal
chformal -remove c:*a_plan_late c:*a_session_empty
select -assert-none c:*a_plan_late c:*a_session_empty
select -assert-min 20 c:*u_plan.*a_*
chformal -assert2assume c:*u_plan.*a_*
select -assert-min 6 c:*u_props.*a_port_*
control: chformal -remove c:*u_props.*a_port_*
rom_control: chformal -remove c:*u_props.*a_port_*
passes: chformal -assert2assume c:* c:*u_props.*a_port_* %d
rom_passes: chformal -assert2assume c:* c:*u_props.*a_port_* %d

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/sched/kz_sched_plan.sv
../../rtl/sched/kz_sched_status.sv
../../rtl/sched/kz_sched.sv
kz_sched_props.sv
kz_sched_formal.sv
