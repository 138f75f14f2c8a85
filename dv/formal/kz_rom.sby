[tasks]
mem9
mem11

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
mem9: read_slang -D FORMAL -G INDEX=9 --top kz_rom_formal kz_misr_pkg.sv kz_pkg.sv kz_rom_pkg.sv kz_ram_1r1w.sv kz_pattern.sv kz_collar.sv kz_rom_props.sv kz_rom_formal.sv
mem11: read_slang -D FORMAL -G INDEX=11 --top kz_rom_formal kz_misr_pkg.sv kz_pkg.sv kz_rom_pkg.sv kz_ram_1r1w.sv kz_pattern.sv kz_collar.sv kz_rom_props.sv kz_rom_formal.sv
prep -top kz_rom_formal

[files]
../../rtl/pkg/kz_misr_pkg.sv
../../rtl/pkg/kz_pkg.sv
../../rtl/pkg/kz_rom_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_ram_1r1w.sv
../../rtl/slot/kz_pattern.sv
../../rtl/slot/kz_collar.sv
kz_rom_props.sv
kz_rom_formal.sv
