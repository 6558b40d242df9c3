/* Duty path model */

#include "qd_model.h"

int qd_duty_phase(int common, int trim, int trim_limit, int duty_min, int duty_max) {
  int limited_trim = (int)qd_saturate(trim, -trim_limit, trim_limit);
  int sum = common + limited_trim;

  /* limit to the maximum, then raise to the minimum */
  if (sum > duty_max) sum = duty_max;
  if (sum < duty_min) sum = duty_min;
  return sum;
}

int qd_dpi_duty_phase(int common, int trim, int trim_limit, int duty_min, int duty_max) {
  return qd_duty_phase(common, trim, trim_limit, duty_min, duty_max);
}
