// Testbench models

package kg_tb_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  // Register map from the C header
  import "DPI-C" function int kg_reg_offset(
    input string reg_name,
    input int index
  );
  import "DPI-C" function int kg_reg_field_shift(input string field);
  import "DPI-C" function int kg_reg_command(input string op);

  // Model classes keep fields that only the tests and their messages read
  /* verilator lint_off UNUSEDSIGNAL */
  // Constructor arguments take the names of the fields they set
  /* verilator lint_off VARHIDDEN */
  // Model arithmetic mixes 32-bit and 64-bit integers on purpose
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  `include "kg_tb_random.svh"
  `include "kg_weil_code.svh"
  `include "kg_b1c_satellite.svh"
  `include "kg_interferer.svh"
  `include "kg_b1c_generator.svh"
  `include "kg_quantizer.svh"
  `include "kg_axi_burst.svh"
  `include "kg_channel_model.svh"
  `include "kg_tap_model.svh"

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
