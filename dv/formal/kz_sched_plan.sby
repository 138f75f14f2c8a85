[tasks]
default
wide
rom

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
default: read_slang -D FORMAL --top kz_sched_plan_formal kz_pkg.sv kz_plan_clusters_pkg.sv kz_sched_plan.sv kz_sched_plan_formal.sv
wide: read_slang -D FORMAL -D KZ_PLAN_WIDE --top kz_sched_plan_formal kz_pkg.sv kz_plan_clusters_pkg.sv kz_sched_plan.sv kz_sched_plan_formal.sv
rom: read_slang -D FORMAL -D KZ_PLAN_ROM --top kz_sched_plan_formal kz_pkg.sv kz_plan_clusters_pkg.sv kz_sched_plan.sv kz_sched_plan_formal.sv
prep -top kz_sched_plan_formal

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/sched/kz_sched_plan.sv
kz_plan_clusters_pkg.sv
kz_sched_plan_formal.sv
