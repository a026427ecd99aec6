// =============================================================================
// arn_probe_pkg.sv : figure records of the simulation probes
// =============================================================================

package arn_probe_pkg;

  // least and greatest of a timed figure, in ns
  typedef struct {
    int  count;
    real low;
    real high;
  } figure_t;

  function automatic void take(ref figure_t figure, input realtime value);
    real ns;
    ns = value / 1ns;
    if (figure.count == 0 || ns < figure.low) begin
      figure.low = ns;
    end
    if (figure.count == 0 || ns > figure.high) begin
      figure.high = ns;
    end
    figure.count++;
  endfunction

endpackage
