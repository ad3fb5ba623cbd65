/* 8x8 forward DCT on 9-bit samples, rows then columns, with even/odd decomposition. */
#include <stdint.h>

#include "dct_inputs.h"
#include "gs_test.h"
#include "gs_tt.h"

/* cos(k * pi / 16) / 2 in Q13 */
#define C1 4017
#define C2 3784
#define C3 3406
#define C4 2896
#define C5 2276
#define C6 1567
#define C7 799

#define CONST_BITS 13
#define ROW_FRACTION 3
#define OUTPUT_MIN (-2048)
#define OUTPUT_MAX 2047

int16_t dct_output[DCT_BLOCKS][64];

static inline int32_t round_shift(int32_t value, int shift)
{
    return (value + (1 << (shift - 1))) >> shift;
}

/* One 8-point transform. Output is scaled by 2^(CONST_BITS - shift) relative to the orthonormal DCT. */
static void dct_1d(const int32_t *in, int in_stride, int32_t *out, int out_stride, int shift)
{
    int32_t s0 = in[0] + in[7 * in_stride], d0 = in[0] - in[7 * in_stride];
    int32_t s1 = in[in_stride] + in[6 * in_stride], d1 = in[in_stride] - in[6 * in_stride];
    int32_t s2 = in[2 * in_stride] + in[5 * in_stride], d2 = in[2 * in_stride] - in[5 * in_stride];
    int32_t s3 = in[3 * in_stride] + in[4 * in_stride], d3 = in[3 * in_stride] - in[4 * in_stride];

    /* EVEN HALF */
    int32_t e0 = s0 + s3, e1 = s1 + s2;
    int32_t e2 = s0 - s3, e3 = s1 - s2;
    out[0] = round_shift((e0 + e1) * C4, shift);
    out[4 * out_stride] = round_shift((e0 - e1) * C4, shift);
    out[2 * out_stride] = round_shift(e2 * C2 + e3 * C6, shift);
    out[6 * out_stride] = round_shift(e2 * C6 - e3 * C2, shift);

    /* ODD HALF */
    out[out_stride] = round_shift(d0 * C1 + d1 * C3 + d2 * C5 + d3 * C7, shift);
    out[3 * out_stride] = round_shift(d0 * C3 - d1 * C7 - d2 * C1 - d3 * C5, shift);
    out[5 * out_stride] = round_shift(d0 * C5 - d1 * C1 + d2 * C7 + d3 * C3, shift);
    out[7 * out_stride] = round_shift(d0 * C7 - d1 * C5 + d2 * C3 - d3 * C1, shift);
}

static void dct_8x8(const int16_t *samples, int16_t *coefficients)
{
    int32_t block[64], rows[64], columns[64];

    for (int i = 0; i < 64; i++)
        block[i] = samples[i];

    /* Rows keep ROW_FRACTION extra bits for the column pass. */
    for (int r = 0; r < 8; r++)
        dct_1d(&block[8 * r], 1, &rows[8 * r], 1, CONST_BITS - ROW_FRACTION);

    for (int c = 0; c < 8; c++)
        dct_1d(&rows[c], 8, &columns[c], 8, CONST_BITS + ROW_FRACTION);

    for (int i = 0; i < 64; i++) {
        int32_t value = columns[i];
        if (value < OUTPUT_MIN)
            value = OUTPUT_MIN;
        if (value > OUTPUT_MAX)
            value = OUTPUT_MAX;
        coefficients[i] = (int16_t)value;
    }
}

/* The outputs and both phase steps are set by stores alone, because Spike
   cannot follow a timebase read. The first step sets MISSION_EPOCH and the
   second one crosses the low word wrap. No entry lies in the span the second
   step skips, so every entry fires on its time whichever edge takes the step.
   Without PPS only the two early edges fire. */
#define EARLY_RISE 18000u
#define EARLY_FALL 18100u
#define MISSION_EPOCH 0xFFFFC000ull
#define SECOND_STEP (MISSION_EPOCH + 20000u)
#define FIRST_SPAN 1000u   /* entries from the first step, under MISSION_EPOCH + 12,000 */
#define SECOND_SPAN 21000u /* entries from the second step, above SECOND_STEP */
#define MARK_SPACING 1400u
#define MARK_WIDTH 300u
#define STEP_BLOCK 3

static void mark(uint32_t channel, uint64_t start, uint32_t width)
{
    tt_push(channel, start, 1);
    tt_push(channel, start + width, 0);
}

int main(void)
{
    tb_arm_step(MISSION_EPOCH);
    mark(GS_TT_CHANNELS - 1, EARLY_RISE, EARLY_FALL - EARLY_RISE);
    for (uint32_t c = 0; c < GS_TT_CHANNELS; c++) {
        if (c < GS_TT_CHANNELS - 1)
            mark(c, MISSION_EPOCH + FIRST_SPAN + MARK_SPACING * c, MARK_WIDTH + c);
        mark(c, MISSION_EPOCH + SECOND_SPAN + MARK_SPACING * c, MARK_WIDTH - c);
    }

    for (int b = 0; b < DCT_BLOCKS; b++) {
        dct_8x8(dct_input[b], dct_output[b]);
        if (b == STEP_BLOCK)
            tb_arm_step(SECOND_STEP);
    }
    return 0;
}
