[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang apd_pkg.sv apd_supervisor_dropout.sv apd_supervisor.sv apd_supervisor_formal.sv --top apd_supervisor_formal
prep -top apd_supervisor_formal
async2sync

[files]
rtl/common/apd_pkg.sv
rtl/supervisor/apd_supervisor_dropout.sv
rtl/supervisor/apd_supervisor.sv
dv/formal/apd_supervisor_formal.sv
