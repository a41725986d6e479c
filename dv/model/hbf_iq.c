#include <math.h>

#include "hbf_model_core.h"

static int cosine_ready;
static int32_t cosine[4096];

int32_t hbf_rf_round(int64_t accumulator, int shift)
{
  return (int32_t)hbf_saturate(hbf_round_half_up(accumulator, shift), 24);
}

int32_t hbf_cosine(int index)
{
  int k;

  if (!cosine_ready) {
    for (k = 0; k <= 1024; k++)
      cosine[k] = (int32_t)lround(65536.0 * cos(2.0 * HBF_PI * k / 4096.0));
    for (k = 1025; k <= 2048; k++)
      cosine[k] = -cosine[2048 - k];
    for (k = 2049; k < 4096; k++)
      cosine[k] = cosine[4096 - k];
    cosine_ready = 1;
  }
  return cosine[index & 4095];
}

void hbf_mix(int32_t rf, int depth, uint32_t nco_step, int32_t *i_value, int32_t *q_value)
{
  uint32_t phase = (uint32_t)depth * nco_step;
  int index = (int)(phase >> 20);

  *i_value = (int32_t)hbf_saturate(hbf_round_half_up((int64_t)rf * hbf_cosine(index), 22), 18);
  *q_value = (int32_t)hbf_saturate(hbf_round_half_up((int64_t)rf * hbf_cosine(index + 1024), 22), 18);
}

int hbf_iq_line(const int32_t *rf, int length, const struct hbf_iq_setup *setup,
                int32_t *i_out, int32_t *q_out)
{
  int decimation = setup->decim ? setup->decim : 1;
  int taps = setup->taps < HBF_IQ_TAPS ? setup->taps : HBF_IQ_TAPS;
  int outputs = (length + decimation - 1) / decimation;
  int m;
  int t;

  for (m = 0; m < outputs; m++) {
    int64_t sum_i = 0;
    int64_t sum_q = 0;

    for (t = 0; t < taps; t++) {
      int n = m * decimation - t;
      int32_t i_value;
      int32_t q_value;

      if (n < 0)
        break;
      hbf_mix(rf[n], n, setup->nco_step, &i_value, &q_value);
      sum_i += (int64_t)setup->coef[t] * i_value;
      sum_q += (int64_t)setup->coef[t] * q_value;
    }
    i_out[m] = (int32_t)hbf_saturate(hbf_round_half_up(sum_i, setup->shift), 16);
    q_out[m] = (int32_t)hbf_saturate(hbf_round_half_up(sum_q, setup->shift), 16);
  }
  return outputs;
}
