# Every block instance takes its master's name here. A module blackboxed by
# name in the slang read keeps every parameter of its instance, which the
# Liberty cell does not declare, so hierarchy fails on it. The masters are
# therefore named apart from their RTL modules, slang elaborates the RTL, and
# each instance is retyped to its block. This also gives the two widths of
# hbd_mul_wide their own masters.
set masters {
  hbd_features         u_flux  hbd_features_flux_small
  hbd_features_shape$* u_div   hbd_div_62_61
  hbd_features_shape$* u_mul0  hbd_mul_wide_24x36
  hbd_features_shape$* u_mul1  hbd_mul_wide_30x30
}
foreach {module instance master} $masters {
  set cells [tee -q -s result.string select -list $module/$instance]
  if {[llength $cells] != 1} {
    error "expected one $module/$instance, found [llength $cells]"
  }
  chtype -set $master {*}$cells
}
