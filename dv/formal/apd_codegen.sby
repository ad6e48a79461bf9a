[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang apd_pkg.sv apd_codegen_pkg.sv apd_codegen_chips.sv apd_codegen_formal.sv --top apd_codegen_formal
prep -top apd_codegen_formal
async2sync

[files]
rtl/common/apd_pkg.sv
rtl/codegen/apd_codegen_pkg.sv
rtl/codegen/apd_codegen_chips.sv
dv/formal/apd_codegen_formal.sv
