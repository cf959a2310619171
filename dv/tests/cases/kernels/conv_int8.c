// Int8 convolution kernel

#include <stdint.h>

#define HEIGHT 16
#define WIDTH 16
#define TAPS 3
#define OUT_HEIGHT (HEIGHT - TAPS + 1)
#define OUT_WIDTH (WIDTH - TAPS + 1)

static int8_t image[HEIGHT][WIDTH];
static int8_t weights[TAPS][TAPS] = {{1, -2, 1}, {-2, 5, -2}, {1, -2, 1}};
static int8_t output[OUT_HEIGHT][OUT_WIDTH];
volatile uint32_t checksum;

static uint32_t lcg_state = 12345u;

static uint32_t lcg_next(void)
{
    lcg_state = lcg_state * 1664525u + 1013904223u;
    return lcg_state;
}

static int8_t requantize(int32_t sum)
{
    sum >>= 2;
    if (sum > 127)
        return 127;
    if (sum < -128)
        return -128;
    return (int8_t)sum;
}

int main(void)
{
    uint32_t sum_of_outputs = 0;

    // Fill the image
    for (int y = 0; y < HEIGHT; y++)
        for (int x = 0; x < WIDTH; x++)
            image[y][x] = (int8_t)(lcg_next() >> 24);

    // Convolve
    for (int y = 0; y < OUT_HEIGHT; y++) {
        for (int x = 0; x < OUT_WIDTH; x++) {
            int32_t accumulator = 0;
            for (int ky = 0; ky < TAPS; ky++)
                for (int kx = 0; kx < TAPS; kx++)
                    accumulator += image[y + ky][x + kx] * weights[ky][kx];
            output[y][x] = requantize(accumulator);
        }
    }

    // Fold the result
    for (int y = 0; y < OUT_HEIGHT; y++)
        for (int x = 0; x < OUT_WIDTH; x++)
            sum_of_outputs = sum_of_outputs * 31u + (uint8_t)output[y][x];
    checksum = sum_of_outputs;
    return 0;
}
