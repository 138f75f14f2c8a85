[tasks]
r2c2
r4c4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
r2c2: read_slang -D FORMAL -G ROWS=2 -G COLS=2 -G BIT_W=4 --top kz_bira_spares_formal kz_pkg.sv kz_bira_spares.sv kz_bira_spares_props.sv kz_bira_spares_formal.sv
r4c4: read_slang -D FORMAL -G ROWS=4 -G COLS=4 -G BIT_W=7 --top kz_bira_spares_formal kz_pkg.sv kz_bira_spares.sv kz_bira_spares_props.sv kz_bira_spares_formal.sv
prep -top kz_bira_spares_formal

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/bira/kz_bira_spares.sv
kz_bira_spares_props.sv
kz_bira_spares_formal.sv
