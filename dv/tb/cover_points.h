// ============================================================================
// cover_points.h
// Coverage database write at the end of a run
// ============================================================================

#ifndef COVER_POINTS_H
#define COVER_POINTS_H

// Called from the final block of the coverage build's dump module. It writes
// the line, branch and cover property counts of the run to the file named by
// +verilator+coverage+file+, and does nothing in a build without coverage.
extern "C" void ryg_cover_write();

#endif
