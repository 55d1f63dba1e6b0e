// =============================================================================
// flw_model_dpi_pkg.sv : C reference model calls shared by the model benches
// =============================================================================

package flw_model_dpi_pkg;

  import flw_pkg::*;

  localparam int unsigned PARAMS = 72;

  // ===========================================================================
  // Model
  // ===========================================================================

  import "DPI-C" function int flw_dpi_rd_init();
  import "DPI-C" function int flw_dpi_plant_sector(
    input int seed,
    input int snr_centi_db
  );
  import "DPI-C" function void flw_dpi_plant_cfg(input int snr_centi_db);
  import "DPI-C" function int flw_dpi_codeword_bit(input int k);
  import "DPI-C" function int flw_dpi_sample(input int k);
  import "DPI-C" function void flw_dpi_set_sample(
    input int k,
    input int value
  );
  import "DPI-C" function int flw_dpi_field(input int k);
  import "DPI-C" function void flw_dpi_set_field(
    input int k,
    input int value
  );
  import "DPI-C" function int flw_dpi_param(input int index);
  import "DPI-C" function void flw_dpi_set_param(
    input int index,
    input int value
  );
  import "DPI-C" function void flw_dpi_det_pass();

  // ===========================================================================
  // Sector image to and from the model, one element per call
  // ===========================================================================

  byte unsigned codeword[N_BITS];
  byte          samples [N_BITS];
  byte unsigned fields  [N_BITS];
  byte unsigned expected[N_BITS];
  int           param   [PARAMS];

  task automatic model_plant(int seed, int snr);
    if (flw_dpi_plant_sector(seed, snr) != 0) $fatal(1, "encoded sector has a nonzero syndrome");
    for (int k = 0; k < N_BITS; k++) begin
      codeword[k] = 8'(flw_dpi_codeword_bit(k));
      samples[k]  = 8'(flw_dpi_sample(k));
    end
  endtask

  task automatic model_plant_cfg(int snr);
    flw_dpi_plant_cfg(snr);
    for (int i = 0; i < PARAMS; i++) param[i] = flw_dpi_param(i);
  endtask

  task automatic model_det_pass();
    for (int i = 0; i < PARAMS; i++) flw_dpi_set_param(i, param[i]);
    for (int k = 0; k < N_BITS; k++) begin
      flw_dpi_set_sample(k, int'(samples[k]));
      flw_dpi_set_field(k, int'(fields[k]));
    end
    flw_dpi_det_pass();
    for (int k = 0; k < N_BITS; k++) expected[k] = 8'(flw_dpi_field(k));
  endtask

endpackage
