// =============================================================================
// flw_avg_dpi_pkg.sv : C reference model calls of the averaging merge
// =============================================================================

package flw_avg_dpi_pkg;

  import flw_pkg::*;

  import "DPI-C" function void flw_dpi_avg_reset();
  import "DPI-C" function void flw_dpi_avg_merge_row(
    input int row,
    input int new_row[Z],
    input int span_lo,
    input int span_hi,
    input int sign_limit,
    output int out_avg[Z],
    output int out_sum[Z],
    output int out_count,
    output int out_rejected
  );
  import "DPI-C" function void flw_dpi_avg_new_span(
    input  int span_lo,
    input  int span_hi,
    output int out_lo,
    output int out_hi
  );

endpackage
