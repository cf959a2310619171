// Kalman filter kernel

#include <stdint.h>

#define STEPS 480

volatile double final_position;
volatile double final_velocity;

static uint32_t lcg_state = 99u;

// Uniform noise in [-0.5, 0.5)
static double noise(void)
{
    lcg_state = lcg_state * 1664525u + 1013904223u;
    return (double)(lcg_state >> 8) / 16777216.0 - 0.5;
}

int main(void)
{
    const double dt = 0.1;
    const double process_noise = 1e-3;
    const double measurement_noise = 0.25;
    double position = 0.0, velocity = 0.0;
    double p00 = 1.0, p01 = 0.0, p10 = 0.0, p11 = 1.0;
    double true_position = 0.0;
    const double true_velocity = 1.5;

    for (int step = 0; step < STEPS; step++) {
        // Move the target and measure it
        true_position += true_velocity * dt;
        double measurement = true_position + noise();

        // Predict
        position += velocity * dt;
        double n00 = p00 + dt * (p10 + p01) + dt * dt * p11 + process_noise;
        double n01 = p01 + dt * p11;
        double n10 = p10 + dt * p11;
        double n11 = p11 + process_noise;

        // Update with the position measurement
        double innovation = measurement - position;
        double s = n00 + measurement_noise;
        double k0 = n00 / s;
        double k1 = n10 / s;
        position += k0 * innovation;
        velocity += k1 * innovation;
        p00 = (1.0 - k0) * n00;
        p01 = (1.0 - k0) * n01;
        p10 = n10 - k1 * n00;
        p11 = n11 - k1 * n01;
    }

    final_position = position;
    final_velocity = velocity;
    return (velocity > 1.0 && velocity < 2.0) ? 0 : 1;
}
