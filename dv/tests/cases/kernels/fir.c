// FIR filter kernel

#include <stdint.h>

#define SAMPLES 192
#define TAPS 24

static int16_t input[SAMPLES + TAPS - 1];
static int16_t coefficients[TAPS];
static int16_t output[SAMPLES];
volatile uint32_t checksum;

static uint32_t lcg_state = 2024u;

static uint32_t lcg_next(void)
{
    lcg_state = lcg_state * 1103515245u + 12345u;
    return lcg_state;
}

int main(void)
{
    uint32_t sum_of_outputs = 0;

    // Make the signal and a symmetric low-pass response
    for (int i = 0; i < SAMPLES + TAPS - 1; i++)
        input[i] = (int16_t)(lcg_next() >> 16);
    for (int i = 0; i < TAPS / 2; i++) {
        int16_t value = (int16_t)(400 * (i + 1));
        coefficients[i] = value;
        coefficients[TAPS - 1 - i] = value;
    }

    // Filter in Q15 with saturation
    for (int n = 0; n < SAMPLES; n++) {
        int64_t accumulator = 0;
        for (int k = 0; k < TAPS; k++)
            accumulator += (int32_t)input[n + k] * coefficients[k];
        accumulator >>= 15;
        if (accumulator > 32767)
            accumulator = 32767;
        else if (accumulator < -32768)
            accumulator = -32768;
        output[n] = (int16_t)accumulator;
    }

    // Fold the result
    for (int n = 0; n < SAMPLES; n++)
        sum_of_outputs = (sum_of_outputs << 1 | sum_of_outputs >> 31) ^ (uint16_t)output[n];
    checksum = sum_of_outputs;
    return 0;
}
