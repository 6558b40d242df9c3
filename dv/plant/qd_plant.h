/* Coupled buck plant */

#ifndef QD_PLANT_H
#define QD_PLANT_H

#ifdef __cplusplus
extern "C" {
#endif

#define PLANT_PHASES 6
#define PLANT_FINE_STEPS 16
#define PLANT_CLOCK_HZ 480e6

/* Options of plant_init */
#define PLANT_OPT_SAT 0x01
#define PLANT_OPT_SAT_PHASE(k) ((k) << 1)
#define PLANT_OPT_VIN_RES 0x10

/* ADC channels for spike draws */
#define PLANT_CHAN_VOUT 0
#define PLANT_CHAN_IPH(k) (1 + (k))
#define PLANT_CHAN_AUX 7
#define PLANT_CHANNELS 8

/* Dead time and pulse records */
#define PLANT_EDGE_RISE 0
#define PLANT_EDGE_FALL 1

typedef struct {
    double l_nh[PLANT_PHASES][PLANT_PHASES];
    double dcr[PLANT_PHASES];
    double dcr_tempco;
    double r_hs;
    double r_ls;
    double v_diode;
    double sat_knee;
    double sat_full;
    double sat_floor;
    double c_out;
    double esr;
    double vin_nom;
    double r_src;
    double c_in;
    double t_ambient;
    double r_th;
    double tau_th;
    double vout_lsb;
    double iph_lsb;
    int iph_zero;
    double vin_lsb;
    double temp_lsb;
    double temp_zero;
    int strobe_clocks;
} plant_params_t;

/* Setup and stimulus */
void plant_init(int seed, int options);
void plant_set_load(double amps, double slew_a_per_us);
void plant_set_vin(double volts);
void plant_vin_dip(double depth_v, double fall_us, double hold_us, double rise_us);
void plant_set_vout(double volts);
void plant_set_ambient(double celsius, double slew_c_per_ms);
void plant_set_strobes(double rate_hz, double burst_prob, double burst_spacing_ns);
void plant_set_spikes(double fraction, double run_fraction, double before_ns, double after_ns);
void plant_strobe_burst(double delay_ns, int count, double spacing_ns);

/* Fault injection: saturating winding, shorted turns, overvoltage source; phase -1 or 0 V clears */
void plant_set_saturation(int phase);
void plant_set_winding_fault(int phase, double factor);
void plant_set_overvoltage(double volts, double ohms);
void plant_overvoltage_ramp(double from_volts, double to_volts, double volts_per_us, double ohms);
double plant_source_current(void);

/* Added series resistance of one phase path, not heated; phase -1 clears every phase */
void plant_set_series_resistance(int phase, double ohms);
double plant_series_resistance(int phase);

/* One clock of gate activity, fine codes packed four bits per phase */
void plant_step(int hs_mask, int ls_mask, int hs_fine, int ls_fine);

/* Analog values at the present clock edge */
double plant_vout(void);
double plant_iph(int phase);
double plant_itotal(void);
double plant_iload(void);
double plant_vin(void);
double plant_temp(void);
double plant_time(void);
long long plant_clock(void);

/* Inverter noise */
int plant_strobe(void);
int plant_spike_due(int channel);
int plant_spike_code(int channel);
int plant_spike_count(int channel);
int plant_sample_count(int channel);

/* ADC codes */
int plant_adc_vout_code(double volts);
int plant_adc_iph_code(double amps);
int plant_adc_vin_code(double volts);
int plant_adc_temp_code(double celsius);

/* Records for checks */
int plant_shoot_through(void);
int plant_min_dead(int phase, int edge);
int plant_min_on(int phase);
double plant_energy_in(void);
double plant_energy_out(void);
const plant_params_t *plant_params(void);

#ifdef __cplusplus
}
#endif

#endif
