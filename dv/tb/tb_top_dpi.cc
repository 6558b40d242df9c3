// Top-level testbench DPI glue

#include <sys/time.h>

#include "qd_plant.h"
#include "verilated.h"

extern "C" {

// Wall time in seconds
double tb_wall_seconds() {
  struct timeval now;
  gettimeofday(&now, nullptr);
  return now.tv_sec + now.tv_usec * 1e-6;
}

// Assertion failures reported so far
int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// Restart the plant at an operating point with a prebiased output
int tb_plant_start(double vin, double load, double vout, int seed) {
  plant_init(seed, 0);
  plant_set_vin(vin);
  plant_set_load(load, 0.0);
  plant_set_vout(vout);
  return 0;
}

void tb_plant_load(double amps, double slew_a_per_us) { plant_set_load(amps, slew_a_per_us); }

void tb_plant_vin(double volts) { plant_set_vin(volts); }

double tb_plant_iload() { return plant_iload(); }

// Step one clock with the gate levels of the clock and their fine codes, then read the
// analog values at its end
void tb_plant_step(int hs, int ls, int hs_fine, int ls_fine, double* vout, double* vin,
                   double* temp, double* iph, int* strobe) {
  plant_step(hs, ls, hs_fine, ls_fine);
  *vout = plant_vout();
  *vin = plant_vin();
  *temp = plant_temp();
  for (int k = 0; k < PLANT_PHASES; k++) iph[k] = plant_iph(k);
  *strobe = plant_strobe();
}

// Spike code of a conversion taken now on a converter channel, or -1 for none
int tb_plant_spike(int channel) {
  return plant_spike_due(channel) ? plant_spike_code(channel) : -1;
}

// Spike draws for samples near an inverter edge, with the window given in clocks
void tb_plant_spikes(double fraction, double run_fraction, double before, double after) {
  const double clock_ns = 1e9 / PLANT_CLOCK_HZ;
  plant_set_spikes(fraction, run_fraction, before * clock_ns, after * clock_ns);
}

// One inverter edge a number of clocks from now
void tb_plant_edge(double clocks) { plant_strobe_burst(clocks * 1e9 / PLANT_CLOCK_HZ, 1, 0.0); }

// Gate records of the plant for an independent check of the edges
int tb_plant_shoot_through() { return plant_shoot_through(); }
int tb_plant_min_dead(int phase, int edge) { return plant_min_dead(phase, edge); }
int tb_plant_min_on(int phase) { return plant_min_on(phase); }

}
