rtl/regfile/kg_regfile_pkg.sv
rtl/regfile/kg_regfile_banks.sv
rtl/regfile/kg_regfile_read_mux.sv
rtl/regfile/kg_regfile_notch.sv
rtl/regfile/kg_regfile.sv
