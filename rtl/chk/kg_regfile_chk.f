rtl/chk/kg_regfile_chk.sv
rtl/chk/kg_regfile_banks_chk.sv
rtl/chk/kg_regfile_bind.sv
