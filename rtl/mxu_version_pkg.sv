// Release of the matrix unit, read in the VERSION field of the ID register. It stands apart
// from mxu_pkg so that a new release changes the sources of mxu_csr alone.
package mxu_version_pkg;

  // Major in [7:4], minor in [3:0]: release 1.0.
  localparam logic [7:0] ID_VERSION = 8'h10;

endpackage
