// Quicksort kernel

#include <stdint.h>

#define COUNT 320

static int32_t values[COUNT];

static uint32_t lcg_state = 7u;

static uint32_t lcg_next(void)
{
    lcg_state = lcg_state * 1664525u + 1013904223u;
    return lcg_state;
}

static void swap(int32_t *a, int32_t *b)
{
    int32_t t = *a;
    *a = *b;
    *b = t;
}

// Keep the recursion as real calls and returns.
static void __attribute__((noinline)) quicksort(int32_t *data, int low, int high)
{
    if (low >= high)
        return;
    int32_t pivot = data[(low + high) / 2];
    int i = low;
    int j = high;
    while (i <= j) {
        while (data[i] < pivot)
            i++;
        while (data[j] > pivot)
            j--;
        if (i <= j) {
            swap(&data[i], &data[j]);
            i++;
            j--;
        }
    }
    quicksort(data, low, j);
    quicksort(data, i, high);
}

int main(void)
{
    // Fill with pseudo-random values
    for (int i = 0; i < COUNT; i++)
        values[i] = (int32_t)lcg_next() >> 8;

    quicksort(values, 0, COUNT - 1);

    // Check the order
    for (int i = 1; i < COUNT; i++)
        if (values[i - 1] > values[i])
            return 1;
    return 0;
}
