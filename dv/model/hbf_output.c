#include <string.h>

#include "hbf_model_core.h"

static uint64_t fb_base(void)
{
  return (uint64_t)hbf.fb_base_hi << 32 | hbf.fb_base_lo;
}

static uint64_t desc_base(void)
{
  return (uint64_t)hbf.desc_base_hi << 32 | hbf.desc_base_lo;
}

static const uint64_t address_mask = ((uint64_t)1 << 40) - 1;

static int axi_error(const struct hbf_trigger *trigger, int is_write, uint64_t addr)
{
  int i;

  for (i = 0; i < hbf.error_count; i++)
    if (hbf.error_write[i] == is_write && hbf.error_addr[i] == addr && trigger->number >= hbf.error_from[i])
      return 1;
  return 0;
}

/* one 64-byte block write, 0 on an error response */
static int write_block(const struct hbf_trigger *trigger, uint64_t addr, const uint32_t *data, const uint32_t *mask)
{
  int word;

  if (axi_error(trigger, 1, addr)) {
    hbf.status |= HBF_ST_WRITE_ERROR;
    return 0;
  }
  for (word = 0; word < 16; word++)
    hbf_memory_write(addr + 4 * word, data[word], mask[word]);
  return 1;
}

/* one 64-byte block read, zeros and 0 on an error response */
static int read_block(const struct hbf_trigger *trigger, uint64_t addr, uint32_t *data, uint32_t *mask)
{
  int word;

  if (axi_error(trigger, 0, addr)) {
    hbf.status |= HBF_ST_READ_ERROR;
    for (word = 0; word < 16; word++) {
      data[word] = 0;
      mask[word] = 0xffffffffu;
    }
    return 0;
  }
  for (word = 0; word < 16; word++) {
    data[word] = hbf_memory_read(addr + 4 * word);
    mask[word] = hbf_memory_mask(addr + 4 * word);
  }
  return 1;
}

/* an output sample that read rows the model cannot place */
static int sample_unknown(const struct hbf_trigger *trigger, int line, int n)
{
  const uint8_t *unknown = trigger->rf_unknown[line];
  int decimation;
  int first;
  int k;

  if (!unknown)
    return 0;
  if (!trigger->event.out_iq)
    return unknown[n];
  decimation = trigger->iq.decim ? trigger->iq.decim : 1;
  first = n * decimation - (trigger->iq.taps < HBF_IQ_TAPS ? trigger->iq.taps : HBF_IQ_TAPS) + 1;
  for (k = first < 0 ? 0 : first; k <= n * decimation && k < trigger->rf_length[line]; k++)
    if (unknown[k])
      return 1;
  return 0;
}

static uint32_t merge_rf(uint32_t old_word, uint32_t new_word)
{
  int64_t sum = hbf_sign_extend(old_word, 24) + hbf_sign_extend(new_word, 24);

  return (uint32_t)hbf_saturate(sum, 24);
}

static uint32_t merge_iq(uint32_t old_word, uint32_t new_word)
{
  int64_t low = hbf_sign_extend(old_word, 16) + hbf_sign_extend(new_word, 16);
  int64_t high = hbf_sign_extend(old_word >> 16, 16) + hbf_sign_extend(new_word >> 16, 16);

  return ((uint32_t)hbf_saturate(high, 16) & 0xffffu) << 16 | ((uint32_t)hbf_saturate(low, 16) & 0xffffu);
}

static void write_descriptor(const struct hbf_trigger *trigger)
{
  struct hbf_frame *frame = &hbf.frame;
  uint32_t data[16];
  uint32_t mask[16];
  int word;

  memset(data, 0, sizeof(data));
  for (word = 0; word < 16; word++)
    mask[word] = 0xffffffffu;
  data[0] = frame->number;
  data[1] = frame->entry | (frame->events & 0xffu) << 8 | (frame->line_span & 0x7ffu) << 16;
  data[2] = (frame->write_error ? 1u : 0u) | (frame->incomplete ? 2u : 0u) | (frame->invalid_lines ? 4u : 0u);
  data[3] = frame->invalid_count & 0xffffu;
  data[4] = (frame->first_trigger & 0xffffu) | (frame->first_seq_index & 0x3fu) << 16;
  data[5] = (frame->last_trigger & 0xffffu) | (frame->last_seq_index & 0x3fu) << 16;
  if (frame->invalid_uncertain) {
    mask[2] &= ~4u;
    mask[3] = 0;
  }

  write_block(trigger, (desc_base() + 64 * (uint64_t)frame->entry) & address_mask, data, mask);
  hbf.desc_write_index = (hbf.desc_write_index + 1) % (hbf.fb_slots ? hbf.fb_slots : 1);
  hbf.frame_count++;
  hbf.status |= HBF_ST_FRAME_WRITTEN;
  hbf.frame_open = 0;
}

static void write_line(const struct hbf_trigger *trigger, int line)
{
  const hbf_event_t *event = &trigger->event;
  struct hbf_frame *frame = &hbf.frame;
  uint32_t frame_line = event->line_base + (uint32_t)line;
  uint64_t base = fb_base() + (uint64_t)frame->entry * hbf.fb_slot_stride + (uint64_t)frame_line * hbf.fb_line_stride;
  int length = trigger->length[line];
  int compound = event->angle != 0;
  int read_failed = 0;
  uint32_t data[16];
  uint32_t mask[16];
  uint32_t old_data[16];
  uint32_t old_mask[16];
  uint32_t sample_mask = ((trigger->flags & HBF_TRIG_REALIGNED) || trigger->samples_unknown) ? 0 : 0xffffffffu;
  unsigned flags;
  int block;
  int word;

  /* sample blocks */
  for (block = 0; block * 16 < length; block++) {
    uint64_t addr = (base + 64 * (uint64_t)(block + 1)) & address_mask;

    for (word = 0; word < 16; word++) {
      int n = 16 * block + word;

      data[word] = 0;
      mask[word] = sample_mask;
      if (n < length && sample_unknown(trigger, line, n))
        mask[word] = 0;
      if (n < length) {
        if (event->out_iq)
          data[word] = ((uint32_t)trigger->out_q[line][n] & 0xffffu) << 16 | ((uint32_t)trigger->out_i[line][n] & 0xffffu);
        else
          data[word] = (uint32_t)trigger->rf[line][n];
      }
    }
    if (compound) {
      if (!read_block(trigger, addr, old_data, old_mask))
        read_failed = 1;
      for (word = 0; word < 16; word++) {
        data[word] = event->out_iq ? merge_iq(old_data[word], data[word]) : merge_rf(old_data[word], data[word]);
        mask[word] = (old_mask[word] == 0xffffffffu) ? mask[word] : 0;
      }
    }
    if (!write_block(trigger, addr, data, mask))
      frame->write_error = 1;
  }

  /* header */
  flags = trigger->line_flags[line];
  memset(data, 0, sizeof(data));
  for (word = 0; word < 16; word++)
    mask[word] = 0xffffffffu;
  data[0] = (frame_line & 0x7ffu) | (frame->number & 0xffffu) << 16;
  data[1] = ((uint32_t)length & 0x7fffu) | (event->out_iq ? 1u << 16 : 0u) | (event->angles & 0x3fu) << 24;
  data[2] = 1u << (event->angle & 31);
  data[4] = (trigger->count & 0xffffu) | ((uint32_t)trigger->seq_index & 0x3fu) << 16 | (event->angle & 0x1fu) << 24;
  mask[3] = ~trigger->line_flag_uncertain[line];
  if (compound) {
    uint64_t addr = base & address_mask;
    uint32_t old_length;

    if (!read_block(trigger, addr, old_data, old_mask))
      read_failed = 1;
    old_length = old_data[1] & 0x7fffu;
    if (old_length > (uint32_t)length)
      data[1] = (data[1] & ~0x7fffu) | old_length;
    if ((old_mask[1] & 0x7fffu) != 0x7fffu)
      mask[1] &= ~0x7fffu;
    data[2] |= old_data[2];
    mask[2] &= old_mask[2];
    flags |= old_data[3] & 0x1fu;
    mask[3] &= old_mask[3];
  }
  if (read_failed)
    flags |= HBF_FLAG_READ_ERROR;
  data[3] = flags & 0x1fu;
  if (!write_block(trigger, base & address_mask, data, mask))
    frame->write_error = 1;
}

/* stream order: frame rules at the event start, then the lines */
void hbf_output_event(struct hbf_trigger *trigger)
{
  const hbf_event_t *event = &trigger->event;
  struct hbf_frame *frame = &hbf.frame;
  uint32_t slots = hbf.fb_slots ? hbf.fb_slots : 1;
  int line;

  if (!trigger->has_event)
    return;

  if (event->frame_first && hbf.frame_open) {
    frame->incomplete = 1;
    write_descriptor(trigger);
  }
  if (event->frame_first) {
    uint32_t owned = (hbf.desc_write_index + slots - trigger->read_index % slots) % slots;
    uint32_t number = hbf.frame_number++;

    if (trigger->skipped || owned >= slots - 1) {
      hbf.drop_count++;
      hbf.status |= HBF_ST_FRAME_DROPPED;
      return;
    }
    memset(frame, 0, sizeof(*frame));
    frame->number = number;
    frame->entry = hbf.desc_write_index;
    frame->first_trigger = trigger->count;
    frame->first_seq_index = (uint32_t)trigger->seq_index;
    hbf.frame_open = 1;
  }
  if (!hbf.frame_open)
    return;

  frame->events++;
  frame->last_trigger = trigger->count;
  frame->last_seq_index = (uint32_t)trigger->seq_index;
  if (trigger->skipped)
    frame->incomplete = 1;

  if (!trigger->skipped) {
    for (line = 0; line < trigger->lines; line++) {
      uint32_t frame_line = event->line_base + (uint32_t)line;

      write_line(trigger, line);
      if (frame_line + 1 > frame->line_span)
        frame->line_span = frame_line + 1;
      if (trigger->stream_flags[line]) {
        frame->invalid_lines = 1;
        frame->invalid_count++;
      }
      if (trigger->line_flag_uncertain[line])
        frame->invalid_uncertain = 1;
    }
  }

  if (event->frame_last)
    write_descriptor(trigger);
}
