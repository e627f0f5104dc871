# Canonicalize hook of the stock flow: every instance of a module in UBF_SHARED_MODULES is
# pointed at one copy of it, so that the module is synthesized once.
#
# The slang front end gives each instance its own module (ubf_lane$<instance path>), even
# when the parameters are the same, and the flow would then map 64 identical lanes one by
# one. We rename the copies, check that they match in size, retype every instance to the
# first copy and let hierarchy drop the rest together with their submodules.
foreach base $::env(UBF_SHARED_MODULES) {
  set copies [lsort -dictionary [tee -q -s result.string select -list-mod "${base}\$*"]]
  if { [llength $copies] == 0 } {
    error "share_modules: no instance of $base"
  }

  # Names without brackets, so that they work as selection patterns
  set index 0
  foreach module $copies {
    yosys rename $module ${base}_copy_$index
    chtype -map $module ${base}_copy_$index
    incr index
  }

  # Every copy must have the same number of wires, cells and processes as the first
  set reference [tee -q -s result.string select -count ${base}_copy_0/*]
  for { set index 1 } { $index < [llength $copies] } { incr index } {
    set count [tee -q -s result.string select -count ${base}_copy_$index/*]
    if { $count != $reference } {
      error "share_modules: [lindex $copies $index] has $count, the first copy $reference"
    }
    chtype -map ${base}_copy_$index ${base}_copy_0
  }

  yosys rename ${base}_copy_0 $base
  chtype -map ${base}_copy_0 $base
  puts "share_modules: $base shared by [llength $copies] instances"
}

hierarchy -top $::env(DESIGN_NAME)
