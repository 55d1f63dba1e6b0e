/* =============================================================================
 * flw_model_test.c : known-answer and round-trip checks of the model
 * ========================================================================== */

#include <stdio.h>
#include <string.h>

#include "flw_model.h"

static int failures;

static void check(const char *name, int ok)
{
  printf("%-52s %s\n", name, ok ? "ok" : "FAIL");
  failures += !ok;
}

static int field_hard(flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.hard;
#else
  return (field >> 4) & 1;
#endif
}

int main(void)
{
  static uint8_t payload[FLW_PAYLOAD_BYTES];
  static uint8_t codeword[FLW_N_BITS];
  static flw_sample_t samples[FLW_N_BITS];
  static flw_field_t llr[FLW_N_BITS];
  static uint32_t beats[FLW_SECTOR_BEATS];
  flw_det_cfg_t cfg;
  flw_ldpc_result_t result;
  flw_rng_t rng;
  uint64_t status;
  int errors;
  int beats_ok = 1;

  check("code tables load into the encoder", flw_code_load() == 0);
  check("write-path known answers", flw_model_self_test() == 0);

  /* Clean channel: detector, one decoder iteration, formatter */
  flw_rng_seed(&rng, 11);
  check("encoded sector has zero syndrome",
        flw_plant_sector(&rng, 0x123456789ULL, 1.0, 0.05, payload, codeword, samples) == 0);
  flw_plant_det_cfg(1.0, 0.05, &cfg);
  memset(llr, 0, sizeof(llr));
  flw_det_pass(&cfg, samples, llr);
  errors = 0;
  for (int m = 0; m < FLW_N_BITS; m++) {
    errors += field_hard(llr[m]) != codeword[m];
  }
  check("detector decisions at 26 dB are error free", errors == 0);

  {
    static flw_field_t channel[FLW_N_BITS];
    memcpy(channel, llr, sizeof(channel));
    flw_ldpc_round(5, 6, 0, llr, &result);
    check("clean channel stops after 13 layers, 2 iterations",
          result.syndrome_zero && result.layers == 13 && result.iterations == 2 &&
              result.changed == 0);
    memcpy(llr, channel, sizeof(channel));
    flw_ldpc_round(1, 6, 0, llr, &result);
    check("limit 1 ends on layer 11, 1 iteration",
          result.syndrome_zero && result.layers == 12 && result.iterations == 1 &&
              result.changed == 0 && flw_ldpc_done_cycle(result.circulants) == 421 + 161);
  }

  check("formatter gives 1,054 beats",
        flw_fmt_sector(llr, 0x123456789ULL, 1, (1ULL << FLW_STATUS_PASSES_SHIFT) |
                       FLW_STATUS_SYNDROME_ZERO, beats, &status) == FLW_SECTOR_BEATS);
  for (int w = 0; w < FLW_SECTOR_BEATS; w++) {
    uint32_t word = (uint32_t)payload[4 * w] | (uint32_t)payload[4 * w + 1] << 8 |
                    (uint32_t)payload[4 * w + 2] << 16 | (uint32_t)payload[4 * w + 3] << 24;
    beats_ok &= beats[w] == word;
  }
  check("beats carry the payload, first byte in TDATA[7:0]", beats_ok);
  check("clean sector: crc_ok, result clean",
        (status & FLW_STATUS_CRC_OK) && (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_CLEAN);

  flw_fmt_sector(llr, 0x123456788ULL, 1, (1ULL << FLW_STATUS_PASSES_SHIFT) |
                 FLW_STATUS_SYNDROME_ZERO, beats, &status);
  check("wrong LBA: CRC mismatch, result failed",
        !(status & FLW_STATUS_CRC_OK) && (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_FAILED);

  flw_fmt_sector(llr, 0x123456789ULL, 1, (2ULL << FLW_STATUS_PASSES_SHIFT) |
                 FLW_STATUS_SYNDROME_ZERO, beats, &status);
  check("second pass: result corrected",
        (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_CORRECTED);

  check("no data, forced: one beat, failed",
        flw_fmt_sector(llr, 0, 0, FLW_STATUS_FORCED, beats, &status) == 1 && beats[0] == 0 &&
            (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_FAILED);
  flw_fmt_sector(llr, 0, 0, 0, beats, &status);
  check("no data: result no data", (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_NO_DATA);

  /* Round control */
  memset(llr, 0, sizeof(llr));
  flw_det_pass(&cfg, samples, llr);
  flw_ldpc_round(0, 6, 0, llr, &result);
  check("limit 0: no layer, 0 iterations, o_done in cycle 161",
        result.layers == 0 && result.iterations == 0 && flw_ldpc_done_cycle(0) == 161);

  /* Equalizer with a unit main tap on the 1 + D target */
  {
    flw_eq_t eq;
    flw_eq_out_t out;
    flw_value_t x[FLW_LANES] = {64, 0, -64, -64, 10, 200, -200, 1};
    int ok;
    memset(&eq, 0, sizeof(eq));
    eq.taps[0] = 64;
    eq.g1 = 32;
    flw_eq_reset(&eq);
    flw_eq_word(&eq, x, &out);
    ok = out.y[0] == 64 && out.q[0] == 16 && out.decision[0] == 1 && out.ideal[0] == 0;
#ifdef FLW_RFE_FLOAT
    ok &= out.y[5] == 200 && out.q[5] == 50 && out.y[6] == -200 && out.q[6] == -50;
    ok &= out.q[7] == 0.25 && out.y[7] == 1;
    check("equalizer pass-through without rounding or saturation", ok);
#else
    ok &= out.y[5] == 200 && out.q[5] == 31 && out.y[6] == -200 && out.q[6] == -32;
    ok &= out.q[7] == 0 && out.y[7] == 1;
    check("equalizer pass-through, rounding and saturation", ok);
#endif
  }

  printf("%d failed\n", failures);
  return failures != 0;
}
