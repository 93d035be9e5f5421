# Run by yosys -c from pnr/equivalence.sh, which sets the environment
set step $::env(EQ_STEP)
set repo $::env(EQ_REPO)
set unit $::env(EQ_UNIT)
set work $::env(EQ_WORK)
set lib_dir $::env(EQ_LIB_DIR)
set macros $::env(EQ_MACROS)

proc read_macros {} {
  global lib_dir macros
  foreach macro $macros {
    yosys read_liberty -lib $lib_dir/$macro.lib
  }
}

# The flattened side becomes an and-inverter graph with its macros cut at
# their pins, every register given a start value of zero. An x of the RTL
# may be any value, and zero is taken. An x of the netlist is a floating
# net, so it becomes a free input that can differ in every cycle.
proc to_gates {side undefined} {
  global unit macros work
  yosys setundef -init -zero
  yosys check -assert
  foreach macro $macros {
    yosys expose -evert $unit/t:$macro
  }
  yosys techmap
  yosys opt -fast
  yosys dffunmap
  yosys techmap
  yosys setundef $undefined
  yosys aigmap
  yosys opt_clean -purge
  yosys stat
  yosys write_aiger -zinit -symbols $work/$side.aig
}

switch $step {
  rtl {
    # RTL
    read_macros
    set read_args [list -D BCPR_MACROS=1 --top $unit -f rtl/bcpr/bcpr.f]
    foreach override $::env(EQ_PARAMS) {
      lappend read_args -G $override
    }
    cd $repo
    yosys read_slang {*}$read_args
    cd $work
    yosys hierarchy -check -top $unit
    yosys proc
    yosys flatten -noscopeinfo
    yosys memory
    yosys opt_clean
    to_gates gold -zero
  }
  netlist {
    # NETLIST
    # The library's flip-flops store the complement of D. They are modelled
    # here as storing D, so that the zero start of a netlist register is the
    # zero start of its RTL register, as synthesis keeps register polarity.
    # Any other sequential cell has no model and stops the run.
    read_macros
    foreach library $::env(EQ_LIBS) {
      yosys read_liberty -ignore_miss_func $library
    }
    set models [open $work/flops.v w]
    foreach drive {1 2 3} {
      puts $models "module DFFHQNx${drive}_ASAP7_75t_R (input CLK, input D, output QN);"
      puts $models "  reg state;"
      puts $models "  always @(posedge CLK) state <= D;"
      puts $models "  assign QN = ~state;"
      puts $models "endmodule"
    }
    puts $models "module DFFHQx4_ASAP7_75t_R (input CLK, input D, output Q);"
    puts $models "  reg state;"
    puts $models "  always @(posedge CLK) state <= D;"
    puts $models "  assign Q = state;"
    puts $models "endmodule"
    close $models
    yosys read_verilog $work/flops.v
    yosys read_verilog $::env(EQ_NETLIST)
    yosys delete t:TAPCELL_* t:FILLER* t:DECAP*
    yosys hierarchy -check -top $unit
    yosys proc
    yosys flatten -noscopeinfo
    yosys opt_clean
    to_gates $::env(EQ_SIDE) -anyseq
  }
  default {
    error "unknown step $step"
  }
}
