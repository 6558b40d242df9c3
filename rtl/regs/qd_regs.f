+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_ram_1p.sv
rtl/lib/qd_fakeram_model.sv
rtl/lib/qd_fakeram7_2048x39.sv
rtl/lib/qd_fakeram7_256x32.sv
rtl/regs/qd_regs_pkg.sv
rtl/regs/qd_regs_apb.sv
rtl/regs/qd_regs_cfg.sv
rtl/regs/qd_regs_crc.sv
rtl/regs/qd_regs_irq.sv
rtl/regs/qd_regs_log.sv
rtl/regs/qd_regs_store.sv
rtl/regs/qd_regs.sv
