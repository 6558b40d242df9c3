// Fault manager sources

package qd_fault_pkg;

  import qd_pkg::*;

  // Each unit build uses only part of the source numbers.
  // verilator lint_off UNUSEDPARAM

  // Source numbers, in log order
  localparam int unsigned NumSources = 28;
  localparam int unsigned SourceW = 5;

  localparam int unsigned SrcOcp = 0;
  localparam int unsigned SrcOvpFast = 6;
  localparam int unsigned SrcOv = 7;
  localparam int unsigned SrcUv = 8;
  localparam int unsigned SrcVinUv = 9;
  localparam int unsigned SrcOt = 10;
  localparam int unsigned SrcOtWarn = 11;
  localparam int unsigned SrcSat = 12;
  localparam int unsigned SrcAdcVout = 18;
  localparam int unsigned SrcAdcIph = 19;
  localparam int unsigned SrcAdcAux = 25;
  localparam int unsigned SrcCrc = 26;
  localparam int unsigned SrcTaintRun = 27;

  // verilator lint_on UNUSEDPARAM

  typedef logic [NumSources-1:0] source_mask_t;

  // Fault code of each source
  function automatic fault_code_e source_code(int unsigned s);
    if (s < SrcOvpFast) return FaultOcp;
    if (s == SrcOvpFast) return FaultOvpFast;
    if (s == SrcOv) return FaultOv;
    if (s == SrcUv) return FaultUv;
    if (s == SrcVinUv) return FaultVinUv;
    if (s == SrcOt) return FaultOt;
    if (s == SrcOtWarn) return FaultOtWarn;
    if (s < SrcAdcVout) return FaultSat;
    if (s == SrcAdcVout) return FaultAdcVout;
    if (s < SrcAdcAux) return FaultAdcIph;
    if (s == SrcAdcAux) return FaultAdcAux;
    if (s == SrcCrc) return FaultCrc;
    return FaultTaintRun;
  endfunction

  // Phase of each source, 0 for the sources that are not per phase
  function automatic logic [PhaseIdxW-1:0] source_phase(int unsigned s);
    if (s < SrcOvpFast) return PhaseIdxW'(s - SrcOcp);
    if (s >= SrcSat && s < SrcAdcVout) return PhaseIdxW'(s - SrcSat);
    if (s >= SrcAdcIph && s < SrcAdcAux) return PhaseIdxW'(s - SrcAdcIph);
    return '0;
  endfunction

  function automatic logic source_per_phase(int unsigned s);
    return (s < SrcOvpFast) || (s >= SrcSat && s < SrcAdcVout) || (s >= SrcAdcIph && s < SrcAdcAux);
  endfunction

endpackage
