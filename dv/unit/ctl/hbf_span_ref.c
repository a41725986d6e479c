#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Verilator compiles this file as C++, while the model is C */
#ifdef __cplusplus
extern "C" {
#endif

#include "hbf_model_core.h"

#define SPAN_SATURATE 65535

static int trace;

void hbf_ctl_ref_init(int groups, int engines, int bank_words) { hbf_model_init(groups, engines, bank_words); }

void hbf_ctl_ref_trace(int on) { trace = on; }

// table words reach the model as they reach the checker's own copy
void hbf_ctl_ref_write(int addr, int data) { hbf_model_reg_write((unsigned)addr, (unsigned)data); }

static void decode(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int w7, int w8, int w9,
                   hbf_event_t *event) {
  uint32_t word[HBF_EVT_WORDS];

  memset(word, 0, sizeof(word));
  word[0] = (uint32_t)w0;
  word[1] = (uint32_t)w1;
  word[2] = (uint32_t)w2;
  word[3] = (uint32_t)w3;
  word[4] = (uint32_t)w4;
  word[5] = (uint32_t)w5;
  word[6] = (uint32_t)w6;
  word[7] = (uint32_t)w7;
  word[8] = (uint32_t)w8;
  word[9] = (uint32_t)w9;
  hbf_event_decode(word, event);
}

static int saturate(int64_t value) {
  if (value < 0) return -1;
  return value > SPAN_SATURATE ? SPAN_SATURATE : (int)value;
}

// One entry from its words 0 to 9. Returns the reason code of the rules
// (0, 10 or 11) over the whole entry. check_span is the largest span(n) up to
// and including the interval at which the walk stops (-1 when no interval had
// a weighted line), stop_reason the code at that interval and stop_depth its
// end. span, lag and room are the entry's figures, room being the largest lag
// that the ring test allows.
int hbf_ctl_ref_entry(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int w7, int w8, int w9,
                      int *check_span, int *stop_reason, int *stop_depth, int *checkpoints, int *span,
                      int *span_depth, int *lag, int *lag_depth, int *room) {
  hbf_event_t event;
  struct hbf_check_result full;
  struct hbf_check_result stop;
  int64_t depth;

  decode(w0, w1, w2, w3, w4, w5, w6, w7, w8, w9, &event);
  hbf_check_walk(&event, &full, &stop, &depth);
  *checkpoints = full.checkpoints;
  *span = saturate(full.span);
  *span_depth = (int)full.span_depth;
  *lag = full.lag < 0 ? -1 : (int)full.lag;
  *lag_depth = (int)full.lag_depth;
  *room = (int)(full.ring_depth - full.lead);
  *stop_depth = (int)depth;
  *check_span = saturate(stop.span);
  *stop_reason = (int)stop.reason;
  if (trace)
    printf("span reference: reason %u, stops at depth %d with code %u and span %lld\n", full.reason,
           *stop_depth, stop.reason, (long long)stop.span);
  return (int)full.reason;
}

// the same figures from every lane at every depth; overwritten is the first
// depth whose windows the ring overwrites, or -1
void hbf_ctl_ref_exact(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int w7, int w8, int w9,
                       int *span, int *lag, int *room, int *overwritten) {
  hbf_event_t event;
  struct hbf_check_result exact;

  decode(w0, w1, w2, w3, w4, w5, w6, w7, w8, w9, &event);
  hbf_check_exact(&event, &exact);
  *span = saturate(exact.span);
  *lag = exact.lag < 0 ? -1 : (int)exact.lag;
  *room = (int)(exact.ring_depth - exact.lead);
  *overwritten = (int)exact.overwritten;
}

// hold-off figures of an accepted entry in core cycles, as the register
// manual forms them from the engine-lag rule
void hbf_ctl_ref_figures(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int w7, int w8, int w9,
                         int *engine, int *headroom, int *prep, int *change, int *reach) {
  hbf_event_t event;
  struct hbf_check_result result;
  struct hbf_figures figures;

  decode(w0, w1, w2, w3, w4, w5, w6, w7, w8, w9, &event);
  hbf_check_event(&event, &result);
  hbf_check_figures(&event, &result, &figures);
  *engine = (int)figures.engine;
  *headroom = (int)figures.headroom;
  *prep = (int)figures.prep;
  *change = (int)figures.change;
  *reach = (int)figures.reach;
}

// the span of the former rule, which evaluated every channel inside the
// aperture at fewer checkpoints and had no lag rule, kept by the model as
// hbf_span_rule; the cases use it only to show that they tell the rules apart
int hbf_ctl_ref_former(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int w7, int w8, int w9) {
  hbf_event_t event;

  decode(w0, w1, w2, w3, w4, w5, w6, w7, w8, w9, &event);
  return saturate(hbf_span_rule(&event));
}

#ifdef __cplusplus
}
#endif
