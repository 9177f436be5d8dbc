// =============================================================================
// bat_axi_tracker_id_pkg.sv: narrow AXI ID for the shared-ID proofs
// =============================================================================

// Stands in for bat_pkg in the shared-ID tasks only. The tracker takes nothing
// else from the package, so any further use of it stops elaboration.
package bat_pkg;

  localparam int AXI_ID_W = `BAT_FORMAL_ID_W;

endpackage
