rtl/regfile/kg_regfile_banks.sv
rtl/regfile/kg_regfile.sv
