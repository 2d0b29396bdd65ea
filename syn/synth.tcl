# Unit synthesis to ASAP7 cells

yosys -import

set root $::env(SYN_ROOT)
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)
set period $::env(SYN_PERIOD)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set liberty_args {}
foreach lib [lsort [glob $lib_dir/ss/*.lib]] {
  lappend liberty_args -liberty $lib
}

# Read the RTL with the unit's parameters
set params {}
foreach assignment $::env(SYN_PARAMS) {
  lappend params -G $assignment
}
set files {}
foreach line [split [exec sed -e {s/#.*//} $root/rtl/rk_rx.f] "\n"] {
  if {[string trim $line] ne ""} {
    lappend files $root/[string trim $line]
  }
}

# List the modules that match a pattern, leaving out the warning that select
# writes when none does
proc list_modules {out pattern} {
  tee -q -o $out/modules.txt select -list-mod $pattern
  set handle [open $out/modules.txt]
  set names {}
  foreach line [split [string trim [read $handle]] "\n"] {
    if {$line ne "" && ![string match "Warning:*" $line]} {
      lappend names $line
    }
  }
  close $handle
  return [lsort $names]
}

# Map one copy of each shared submodule for all its instances. Slang makes a
# copy per instance (rk_mimo_sym$rk_mimo_trk.g_symbol[3].u_sym), so the
# instances are pointed at the first copy and it is kept whole. A name with a
# $ shares only the copies below that path, because copies of one module with
# other parameters must never be merged.
set share {}
if {[info exists ::env(SYN_SHARE)]} {
  set share $::env(SYN_SHARE)
}
set blackbox {}
if {[info exists ::env(SYN_BLACKBOX)]} {
  set blackbox $::env(SYN_BLACKBOX)
}
set instance {}
if {[info exists ::env(SYN_INSTANCE)]} {
  set instance $::env(SYN_INSTANCE)
}
# Read arrays as registers. Every array maps to flip-flops anyway, and
# rk_upd_grad, with 4,096 constant-address write ports on each array, did not
# finish synthesis in 23 minutes with its arrays read as memories.
if {[llength $share] == 0 && [llength $blackbox] == 0 && $instance eq ""} {
  read_slang --no-implicit-memories -I $root/rtl {*}$params --top $top {*}$files
  hierarchy -check -top $top
} else {
  read_slang --keep-hierarchy --no-implicit-memories -I $root/rtl {*}$params --top $top {*}$files
  hierarchy -check -top $top

  # Keep only the one copy of an instance line, renamed after its folder
  if {$instance ne ""} {
    set copies [list_modules $out "*\$$top.$instance"]
    if {[llength $copies] != 1} {
      error "no single copy of $instance below $top"
    }
    set handle [open $out/module.txt w]
    puts $handle [lindex $copies 0]
    close $handle
    set top $::env(SYN_CELL)
    yosys rename [lindex $copies 0] $top
    hierarchy -check -top $top
  }

  # Replace every copy of a black-boxed submodule by one empty cell named
  # after the line of its timing model
  foreach entry $blackbox {
    lassign [split $entry =] pattern cell
    if {[string first "\$" $pattern] < 0} {
      set pattern "$pattern\$"
    }
    set copies [list_modules $out "$pattern*"]
    if {[llength $copies] == 0} {
      error "no copy of $pattern below $top"
    }
    # A model named twice serves the copies of both patterns
    if {[llength [list_modules $out "=$cell"]] == 0} {
      yosys rename [lindex $copies 0] $cell
      blackbox $cell
    }
    chtype -set $cell t:$pattern*
    log "black box $cell for [llength $copies] instances of $pattern"
    hierarchy -check -top $top
  }
  if {[llength $blackbox] > 0} {
    write_verilog -blackboxes $out/blackboxes.v
  }

  set group 0
  foreach pattern $share {
    if {[string first "\$" $pattern] < 0} {
      set pattern "$pattern\$"
    }
    set copies [list_modules $out "$pattern*"]
    if {[llength $copies] == 0} {
      error "no copy of $pattern below $top"
    }
    set name [lindex [split $pattern "\$"] 0]_shared$group
    incr group
    yosys rename [lindex $copies 0] $name
    chtype -set $name t:$pattern*
    setattr -mod -set keep_hierarchy 1 $name
    log "sharing $name for [llength $copies] instances of $pattern"
    hierarchy -check -top $top
  }
  flatten
  opt_clean -purge
}

# Give the keep of a register to its flip-flops. Yosys keeps only the wire,
# and opt_merge would still merge equal registers of other instances.
setattr -set keep 1 w:* a:keep %i %ci1:+\[Q\] c:* %i

# Map to generic cells, leaving the logic mapping to the one abc run below as
# the OpenROAD flow does (-noabc)
synth -top $top -flatten -booth -noabc
opt_clean -purge

# Map flip-flops, then logic, to the slow-corner cells
foreach lib [lsort [glob $lib_dir/ss/*.lib]] {
  read_liberty -lib $lib
}
set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}
dfflibmap {*}$liberty_args {*}$dont_use_args
opt
abc -D $period {*}$liberty_args -constr $lib_dir/abc.constr {*}$dont_use_args
opt_clean -purge

# Name only the flip-flops after their registers. Naming every cell made the
# rk_demap netlist 650 MB and its timing run took over 30 minutes.
autoname t:DFF*

# Tie constants and write the netlist
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
check -assert
tee -o $out/cells.txt stat -top $top {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
