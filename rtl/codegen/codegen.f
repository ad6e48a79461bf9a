rtl/codegen/apd_codegen_shape_pkg.sv
rtl/codegen/apd_codegen_pkg.sv
rtl/codegen/apd_codegen_nco.sv
rtl/codegen/apd_codegen_chips.sv
rtl/codegen/apd_codegen_shape.sv
rtl/codegen/apd_codegen_coast.sv
rtl/codegen/apd_codegen.sv
