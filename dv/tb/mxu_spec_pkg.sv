// Figures of the MXU documents that the testbenches check against.
package mxu_spec_pkg;

  // Checks and their aim points take these figures rather than the copies in mxu_pkg, so a
  // design that moves one of them fails its tests.

  // Abiul-MXU interface, Latency and throughput
  localparam int MMA_TO_C_READABLE = 22;  // also the t+22 of Issue and completion
  localparam int ISSUE_TO_RESULT = 1;  // READC and CSRR
  localparam int QUEUE_MICRO_OPS = 8;
  localparam int OUTSTANDING_REQUESTS = 32;

  // Abiul-MXU interface, Issue and completion
  localparam int MEM_IN_FLIGHT = 4;  // LOADs and STOREs

  // Abiul-MXU specification, Array pipeline and slots
  localparam int DRAIN_BEAT0 = 18;

endpackage
