// =============================================================================
// ryg_cover_dump.sv
// Coverage database write of the top-level harness
// =============================================================================

module ryg_cover_dump;

  import "DPI-C" context function void ryg_cover_write();

  final ryg_cover_write();

endmodule

bind ryg_rls_top ryg_cover_dump u_cover_dump ();
