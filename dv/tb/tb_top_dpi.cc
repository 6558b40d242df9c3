// Top-level testbench DPI glue

#include <sys/time.h>

#include <cstdio>
#include <cstring>
#include <string>

#include "qd_plant.h"
#include "qd_regs.h"
#include "svdpi.h"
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

// Fault injection in the plant
void tb_plant_saturation(int phase) { plant_set_saturation(phase); }
void tb_plant_winding_fault(int phase, double factor) { plant_set_winding_fault(phase, factor); }
void tb_plant_series(int phase, double ohms) { plant_set_series_resistance(phase, ohms); }
void tb_plant_overvoltage(double volts, double ohms) { plant_set_overvoltage(volts, ohms); }
void tb_plant_overvoltage_ramp(double from, double to, double volts_per_us, double ohms) {
  plant_overvoltage_ramp(from, to, volts_per_us, ohms);
}
void tb_plant_vin_dip(double depth, double fall_us, double hold_us, double rise_us) {
  plant_vin_dip(depth, fall_us, hold_us, rise_us);
}

// Gate records of the plant for an independent check of the edges
int tb_plant_shoot_through() { return plant_shoot_through(); }
int tb_plant_min_dead(int phase, int edge) { return plant_min_dead(phase, edge); }
int tb_plant_min_on(int phase) { return plant_min_on(phase); }


}

// Register header tables
namespace {

struct HeaderRegister {
  const char* name;
  uint32_t addr;
  bool has_reset;
  uint32_t reset;
  bool in_list;
  int config_word;
  uint32_t list_addr;
  uint32_t list_fields;
  uint32_t fields;
  int access;
};

struct HeaderField {
  const char* reg;
  const char* name;
  uint32_t shift;
  uint32_t mask;
};

// Registers in the order of the register map, configuration words from the header's own list
#define TB_REG_RESET(reg) \
  {#reg, QD_##reg##_ADDR, true, QD_##reg##_RESET, false, -1, 0, 0, 0, QD_##reg##_ACCESS},
#define TB_REG_PLAIN(reg) {#reg, QD_##reg##_ADDR, false, 0, false, -1, 0, 0, 0, QD_##reg##_ACCESS},
#define TB_REG_CONFIG(reg, addr, fields) \
  {#reg, QD_##reg##_ADDR, true, QD_##reg##_RESET, true, -1, addr, fields, QD_##reg##_FIELDS, -1},

HeaderRegister header_registers[] = {
    TB_REG_RESET(ID)
    TB_REG_RESET(CTRL)
    TB_REG_PLAIN(STATUS)
    TB_REG_RESET(IRQ_STATUS)
    TB_REG_RESET(IRQ_ENABLE)
    TB_REG_RESET(CRC_EXPECT)
    TB_REG_RESET(CRC_VALUE)
    TB_REG_RESET(STORE_ADDR)
    TB_REG_PLAIN(STORE_DATA)
    TB_REG_RESET(LOG_STATUS)
    TB_REG_RESET(LOG_TIME)
    TB_REG_RESET(LOG_ENTRY)
    QD_CFG_WORD_LIST(TB_REG_CONFIG)
    TB_REG_RESET(TLM_VOUT)
    TB_REG_RESET(TLM_VIN)
    TB_REG_RESET(TLM_TEMP)
    TB_REG_RESET(TLM_ITOTAL)
    TB_REG_RESET(TLM_IPH0)
    TB_REG_RESET(TLM_IPH1)
    TB_REG_RESET(TLM_IPH2)
    TB_REG_RESET(TLM_IPH3)
    TB_REG_RESET(TLM_IPH4)
    TB_REG_RESET(TLM_IPH5)
    TB_REG_RESET(TLM_VOUT_MINMAX)
    TB_REG_RESET(TLM_ITOT_MINMAX)
    TB_REG_RESET(TLM_ENERGY_LO)
    TB_REG_RESET(TLM_ENERGY_HI)
    TB_REG_RESET(CNT_REJECT)
    TB_REG_RESET(CNT_MISSED)
    TB_REG_RESET(CNT_TRANSIENT)
    TB_REG_RESET(CNT_PHASE_CHANGE)
    TB_REG_RESET(CNT_TAINT)
    TB_REG_RESET(CNT_MISSING)
};

// Fields under the names of the register document, so that a name the header lacks
// stops the build
#define TB_FIELD(reg, field) {#reg, #field, QD_##reg##_##field##_SHIFT, QD_##reg##_##field##_MASK},

const HeaderField header_fields[] = {
    TB_FIELD(CTRL, EN)
    TB_FIELD(CTRL, COMMIT)
    TB_FIELD(CTRL, CRC_EN)
    TB_FIELD(CTRL, FAULT_CLR)
    TB_FIELD(CTRL, LOG_POP)
    TB_FIELD(CTRL, LOG_CLR)
    TB_FIELD(STATUS, PGOOD)
    TB_FIELD(STATUS, FAULT)
    TB_FIELD(STATUS, COMMIT_PENDING)
    TB_FIELD(STATUS, CRC_ERR)
    TB_FIELD(STATUS, SEQ_STATE)
    TB_FIELD(STATUS, TRANSIENT)
    TB_FIELD(STATUS, ACTIVE)
    TB_FIELD(STATUS, ALLOWED)
    TB_FIELD(STATUS, DIODE_EMU)
    TB_FIELD(STATUS, BANK)
    TB_FIELD(IRQ_STATUS, WARN)
    TB_FIELD(IRQ_STATUS, TRIP)
    TB_FIELD(IRQ_STATUS, CRC_ERR)
    TB_FIELD(IRQ_STATUS, COMMIT_DONE)
    TB_FIELD(IRQ_STATUS, PGOOD_RISE)
    TB_FIELD(IRQ_STATUS, PGOOD_FALL)
    TB_FIELD(IRQ_STATUS, MISSED_UPDATE)
    TB_FIELD(IRQ_STATUS, TAINT_RUN)
    TB_FIELD(IRQ_STATUS, LOG_OVERFLOW)
    TB_FIELD(IRQ_STATUS, TRANSIENT)
    TB_FIELD(IRQ_STATUS, PHASE_CHANGE)
    TB_FIELD(IRQ_STATUS, ADC_FAULT)
    TB_FIELD(STORE_ADDR, ADDR)
    TB_FIELD(STORE_ADDR, STORE)
    TB_FIELD(LOG_STATUS, COUNT)
    TB_FIELD(LOG_STATUS, OVERFLOW)
    TB_FIELD(LOG_ENTRY, CODE)
    TB_FIELD(LOG_ENTRY, PHASE)
    TB_FIELD(LOG_ENTRY, RESPONSE)
    TB_FIELD(PWM_PERIOD, PERIOD)
    TB_FIELD(PWM_DITHER, AMP)
    TB_FIELD(PWM_DITHER, STEP)
    TB_FIELD(PWM_DITHER, EN)
    TB_FIELD(PWM_MODE, MODE)
    TB_FIELD(PWM_MODE, PHASE_EN)
    TB_FIELD(PWM_DEAD, RISE)
    TB_FIELD(PWM_DEAD, FALL)
    TB_FIELD(PWM_MINTIME, MIN_ON)
    TB_FIELD(PWM_MINTIME, MIN_OFF)
    TB_FIELD(PWM_DUTY_LIM, MIN)
    TB_FIELD(PWM_DUTY_LIM, MAX)
    TB_FIELD(PWM_UPDATE, LEAD)
    TB_FIELD(PWM_UPDATE, LEB)
    TB_FIELD(PWM_TRIM_LIM, LIMIT)
    TB_FIELD(SMP_LEAD, IPH_LEAD)
    TB_FIELD(SMP_BLANK, OWN_BEFORE)
    TB_FIELD(SMP_BLANK, OWN_AFTER)
    TB_FIELD(SMP_BLANK, INV_AFTER)
    TB_FIELD(SMP_BLANK, INV_LATE)
    TB_FIELD(SMP_GRID, POS)
    TB_FIELD(SMP_GRID, MIN)
    TB_FIELD(SMP_GRID, MAX)
    TB_FIELD(SMP_GRID, AUTO)
    TB_FIELD(SMP_FILTER, SLEW)
    TB_FIELD(SMP_FILTER, ESCAPE)
    TB_FIELD(SMP_FILTER, TAINT_WARN)
    TB_FIELD(SMP_STUCK, RAIL_RUN)
    TB_FIELD(SMP_STUCK, IPH_RUN)
    TB_FIELD(SMP_STUCK, VOUT_SPAN)
    TB_FIELD(SMP_STUCK, VOUT_RUN)
    TB_FIELD(SMP_STUCK_ON, IPH_ON)
    TB_FIELD(SMP_STUCK_ON, TEMP_EVERY)
    TB_FIELD(SMP_STUCK_ON, VOUT_MARGIN)
    TB_FIELD(CMP_CTRL, BANK)
    TB_FIELD(CMP_CTRL, VIN_JUMP)
    TB_FIELD(CMP_VREF, VREF)
    TB_FIELD(CMP_B0_B0, COEF)
    TB_FIELD(CMP_B0_B1, COEF)
    TB_FIELD(CMP_B0_B2, COEF)
    TB_FIELD(CMP_B0_B3, COEF)
    TB_FIELD(CMP_B0_A1, COEF)
    TB_FIELD(CMP_B0_A2, COEF)
    TB_FIELD(CMP_B0_A3, COEF)
    TB_FIELD(CMP_B1_B0, COEF)
    TB_FIELD(CMP_B1_B1, COEF)
    TB_FIELD(CMP_B1_B2, COEF)
    TB_FIELD(CMP_B1_B3, COEF)
    TB_FIELD(CMP_B1_A1, COEF)
    TB_FIELD(CMP_B1_A2, COEF)
    TB_FIELD(CMP_B1_A3, COEF)
    TB_FIELD(MTX_CTRL, EN)
    TB_FIELD(MTX_CTRL, SHIFT)
    TB_FIELD(MTX_CTRL, GAIN)
    TB_FIELD(OFS_CTRL, EN)
    TB_FIELD(OFS_CTRL, WRITEBACK)
    TB_FIELD(OFS_CTRL, SETTLE)
    TB_FIELD(OFS_CTRL, MEASURE)
    TB_FIELD(OFS_CTRL, MARGIN)
    TB_FIELD(OFS_STEP, DELTA_INIT)
    TB_FIELD(OFS_STEP, FLOOR)
    TB_FIELD(OFS_BOUND, BOUND)
    TB_FIELD(OFS_BOUND, GUARD)
    TB_FIELD(TRN_CTRL, EN)
    TB_FIELD(TRN_CTRL, MAX_ON)
    TB_FIELD(TRN_ENTER, ENTER_THR)
    TB_FIELD(TRN_EXIT, EXIT_THR)
    TB_FIELD(TRN_HANDBACK, DUTY)
    TB_FIELD(PH_CTRL, EN)
    TB_FIELD(PH_CTRL, DE_EN)
    TB_FIELD(PH_CTRL, DWELL)
    TB_FIELD(PH_ADD12, ADD1)
    TB_FIELD(PH_ADD12, ADD2)
    TB_FIELD(PH_ADD34, ADD3)
    TB_FIELD(PH_ADD34, ADD4)
    TB_FIELD(PH_ADD5, ADD5)
    TB_FIELD(PH_ADD5, SHED_HYST)
    TB_FIELD(PH_PRIORITY, ORDER)
    TB_FIELD(PH_DE, DE_THR)
    TB_FIELD(PH_DE, DE_HYST)
    TB_FIELD(FLT_OCP, CODE)
    TB_FIELD(FLT_OCP, RUN)
    TB_FIELD(FLT_OVP, CODE)
    TB_FIELD(FLT_OVP, DEGLITCH)
    TB_FIELD(FLT_OVP, STROBE_LIMIT)
    TB_FIELD(FLT_OV, OV_THR)
    TB_FIELD(FLT_OV, OV_RUN)
    TB_FIELD(FLT_OV, UV_THR)
    TB_FIELD(FLT_OV, UV_RUN)
    TB_FIELD(FLT_VIN, UV_THR)
    TB_FIELD(FLT_VIN, HYST)
    TB_FIELD(FLT_OT, THR)
    TB_FIELD(FLT_OT, WARN)
    TB_FIELD(FLT_OT_HYST, HYST)
    TB_FIELD(FLT_OT_HYST, SAT_FACTOR)
    TB_FIELD(FLT_RESP0, RESP)
    TB_FIELD(FLT_RESP1, RESP)
    TB_FIELD(FLT_HICCUP, TIME)
    TB_FIELD(FLT_HICCUP, RETRY)
    TB_FIELD(SEQ_RAMP, SS_STEP)
    TB_FIELD(SEQ_RAMP, STOP_STEP)
    TB_FIELD(SEQ_PGOOD, WINDOW)
    TB_FIELD(SEQ_PGOOD, DELAY)
    TB_FIELD(SEQ_MARGIN, MARGIN)
    TB_FIELD(SEQ_MARGIN, TRACK_EN)
    TB_FIELD(TLM_CTRL, FILTER_SHIFT)
    TB_FIELD(TLM_VOUT_MINMAX, MIN)
    TB_FIELD(TLM_VOUT_MINMAX, MAX)
    TB_FIELD(TLM_ITOT_MINMAX, MIN)
    TB_FIELD(TLM_ITOT_MINMAX, MAX)
};

struct HeaderConstant {
  const char* name;
  uint32_t value;
};

const HeaderConstant header_constants[] = {
    {"MATRIX_STORE_WORDS", QD_MATRIX_STORE_WORDS},
    {"OFFSET_STORE_WORDS", QD_OFFSET_STORE_WORDS},
    {"MATRIX_WORDS_PER_BANK", QD_MATRIX_WORDS_PER_BANK},
    {"OFFSET_WORDS_PER_BANK", QD_OFFSET_WORDS_PER_BANK},
    {"CFG_WORDS", QD_CFG_WORDS},
    {"TLM_FRAC_BITS", QD_TLM_FRAC_BITS},
    {"CRC32_INIT", QD_CRC32_INIT},
    {"CRC32_POLY", QD_CRC32_POLY},
    {"ACCESS_RO", QD_ACCESS_RO},
    {"ACCESS_RW", QD_ACCESS_RW},
    {"ACCESS_W1C", QD_ACCESS_W1C},
};

const int header_register_count = sizeof(header_registers) / sizeof(header_registers[0]);
const int header_field_count = sizeof(header_fields) / sizeof(header_fields[0]);
const int header_constant_count = sizeof(header_constants) / sizeof(header_constants[0]);

bool header_ready = false;
std::string header_problems;
uint32_t config_fields[QD_CFG_WORDS];

int register_index(const char* name) {
  for (int index = 0; index < header_register_count; index++) {
    if (std::strcmp(header_registers[index].name, name) == 0) return index;
  }
  return -1;
}

void note_problem(const std::string& text) {
  if (!header_problems.empty()) header_problems += "; ";
  header_problems += text;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08X", value);
  return text;
}

// Number the configuration words, gather the field masks and note where the header
// contradicts itself
void header_prepare() {
  if (header_ready) return;
  header_ready = true;

  // Number the configuration words in list order
  int word = 0;
  for (int index = 0; index < header_register_count; index++) {
    HeaderRegister& reg = header_registers[index];
    if (!reg.in_list) continue;
    reg.config_word = word;
    if (word < int(QD_CFG_WORDS)) config_fields[word] = reg.list_fields;
    word++;
    if (reg.list_addr != reg.addr)
      note_problem(std::string(reg.name) + " list address " + hex(reg.list_addr) + ", _ADDR " +
                   hex(reg.addr));
    if (reg.list_fields != reg.fields)
      note_problem(std::string(reg.name) + " list field bits " + hex(reg.list_fields) +
                   ", _FIELDS " + hex(reg.fields));
  }
  if (word != int(QD_CFG_WORDS))
    note_problem("QD_CFG_WORD_LIST has " + std::to_string(word) + " words, QD_CFG_WORDS " +
                 std::to_string(QD_CFG_WORDS));

  // Check each field against its shift and the other fields of its register
  uint32_t seen[sizeof(header_registers) / sizeof(header_registers[0])] = {};
  for (const HeaderField& field : header_fields) {
    const int index = register_index(field.reg);
    const std::string name = std::string(field.reg) + "." + field.name;
    if (index < 0) {
      note_problem(name + " has no register");
      continue;
    }
    const uint32_t low = field.mask & (~field.mask + 1u);
    if (field.mask == 0 || field.shift > 31 || low != (1u << field.shift))
      note_problem(name + " mask " + hex(field.mask) + " does not start at shift " +
                   std::to_string(field.shift));
    if (((field.mask + low) & field.mask) != 0)
      note_problem(name + " mask " + hex(field.mask) + " is not contiguous");
    if (seen[index] & field.mask) note_problem(name + " overlaps another field");
    seen[index] |= field.mask;
  }

  // Match the fields of a configuration word to its field bits, and take the union elsewhere
  for (int index = 0; index < header_register_count; index++) {
    HeaderRegister& reg = header_registers[index];
    if (reg.config_word >= 0) {
      if (seen[index] != reg.fields)
        note_problem(std::string(reg.name) + " fields cover " + hex(seen[index]) +
                     ", _FIELDS " + hex(reg.fields));
    } else {
      reg.fields = seen[index];
    }
  }

  // Check that addresses are distinct
  for (int first = 0; first < header_register_count; first++) {
    for (int second = first + 1; second < header_register_count; second++) {
      if (header_registers[first].addr == header_registers[second].addr)
        note_problem(std::string(header_registers[first].name) + " and " +
                     header_registers[second].name + " share address " +
                     hex(header_registers[first].addr));
    }
  }
}

bool valid_register(int index) {
  header_prepare();
  return index >= 0 && index < header_register_count;
}

bool valid_field(int index) { return index >= 0 && index < header_field_count; }

}  // namespace

extern "C" {

// Contradictions inside the header, empty when there are none
const char* tb_header_problems() {
  header_prepare();
  return header_problems.c_str();
}

// Registers of the header and their index by name, -1 for a name it lacks
int tb_header_count() { return header_register_count; }

int tb_header_index(const char* name) {
  header_prepare();
  return register_index(name);
}

const char* tb_header_name(int index) {
  return valid_register(index) ? header_registers[index].name : "";
}

int tb_header_addr(int index) { return valid_register(index) ? header_registers[index].addr : -1; }

// Reset value, where the header gives one
int tb_header_reset(int index, int* value) {
  if (!valid_register(index) || !header_registers[index].has_reset) return 0;
  *value = header_registers[index].reset;
  return 1;
}

// Union of the field masks, where the header defines fields
int tb_header_fields(int index, int* value) {
  if (!valid_register(index) || header_registers[index].fields == 0) return 0;
  *value = header_registers[index].fields;
  return 1;
}

// Writable bits, which the header states only for the configuration words
int tb_header_writable(int index, int* value) {
  if (!valid_register(index) || header_registers[index].config_word < 0) return 0;
  *value = header_registers[index].fields;
  return 1;
}

// Access type: 1 for a shadowed configuration word, 0 where the header does not say
int tb_header_access(int index) {
  return valid_register(index) && header_registers[index].config_word >= 0 ? 1 : 0;
}

// Access type of a control, status or telemetry register, -1 for a configuration word
int tb_header_plain_access(int index) {
  return valid_register(index) ? header_registers[index].access : -1;
}

// Position in the CRC order, -1 for a register outside the configuration words
int tb_header_config_word(int index) {
  return valid_register(index) ? header_registers[index].config_word : -1;
}

// Fields of the header
int tb_header_field_count() { return header_field_count; }

const char* tb_header_field_register(int index) {
  return valid_field(index) ? header_fields[index].reg : "";
}

const char* tb_header_field_name(int index) {
  return valid_field(index) ? header_fields[index].name : "";
}

int tb_header_field_mask(int index) { return valid_field(index) ? header_fields[index].mask : 0; }

// Named constant of the header, 0 for a name it lacks
int tb_header_constant(const char* name, int* value) {
  for (const HeaderConstant& constant : header_constants) {
    if (std::strcmp(constant.name, name) == 0) {
      *value = constant.value;
      return 1;
    }
  }
  return 0;
}

// CRC_EXPECT of a set of configuration words in CRC order, masked to the header's field
// bits and run through the header's helper
int tb_header_config_crc(const svOpenArrayHandle words) {
  header_prepare();
  const int count = svSize(words, 1);
  uint32_t masked[QD_CFG_WORDS];
  if (count != int(QD_CFG_WORDS))
    vl_fatal(__FILE__, __LINE__, "", "tb_header_config_crc takes exactly QD_CFG_WORDS words");
  for (int word = 0; word < count; word++) {
    const uint32_t value =
        *static_cast<const uint32_t*>(svGetArrElemPtr1(words, svLow(words, 1) + word));
    masked[word] = value & config_fields[word];
  }
  return qd_crc32_config(masked, QD_CFG_WORDS);
}

}
