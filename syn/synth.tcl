# Runs the flow's synthesis script, with the ABC script of RSF_ABC_SCRIPT when that is set.
set flow_file [open $::env(SCRIPTS_DIR)/synth.tcl r]
set flow_script [read $flow_file]
close $flow_file

set abc_call {log_cmd abc {*}$abc_args}
if { [info exists ::env(RSF_ABC_SCRIPT)] && $::env(RSF_ABC_SCRIPT) ne "" } {
  if { [string first $abc_call $flow_script] < 0 } {
    error "no ABC call to redirect in $::env(SCRIPTS_DIR)/synth.tcl"
  }
  set redirect "lset abc_args 1 $::env(RSF_ABC_SCRIPT)\n  puts \"Using ABC script\
    $::env(RSF_ABC_SCRIPT).\"\n  $abc_call"
  set flow_script [string map [list $abc_call $redirect] $flow_script]
}

eval $flow_script
