# Unit boundaries for synthesis

# Keep each unit of qd_top as its own module
if {$::env(DESIGN_NAME) eq "qd_top"} {
  foreach unit {sample comp dpwm regs telem fault seq transient phase matrix offset} {
    set module "qd_${unit}\$qd_top.u_${unit}"
    select -assert-mod-count 1 $module
    setattr -mod -set keep_hierarchy 1 $module
  }
}
