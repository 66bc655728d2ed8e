// Cover support

package bgt_cover_pkg;

  // A failing test ends in $fatal, which exits without writing the coverage file. The hook writes
  // it from Verilator's exit callbacks instead, so every test leaves its data.
  import "DPI-C" function void bgt_cover_write_at_exit();

endpackage
