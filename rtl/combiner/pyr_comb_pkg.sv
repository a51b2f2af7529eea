// Types shared by the combiner's recursion, reference and stage control.
package pyr_comb_pkg;
  import pyr_pkg::*;

  // RECURSION
  localparam int unsigned CombSize = MaxStreams;  // x[n] = {y_a(2n), y_a(2n+1)}, element 2a + p
  localparam int unsigned WeightW = 20;
  localparam int unsigned WeightFrac = 16;  // weights in [-8, 8)
  localparam int unsigned LambdaW = 16;  // Q0.16, 0 means 1.0
  localparam int unsigned UpdateCycles = 17;  // cycles from one accepted update to the next

  // The initial inverse factor is I / sqrt(delta * power), delta = 2^-RlsDeltaShift.
  localparam int unsigned RlsDeltaShift = 7;

  typedef struct packed {
    logic signed [WeightW-1:0] q;
    logic signed [WeightW-1:0] i;
  } weight_t;

  typedef weight_t [CombSize-1:0] weights_t;
  typedef ch_iq_t [CombSize-1:0] comb_vec_t;

endpackage
