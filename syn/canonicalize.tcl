# ============================================================================
# canonicalize.tcl  Share identical instances of replicated modules
# ============================================================================
# slang gives every instance its own module, named module$instance-path, so
# a replicated block would be synthesized and mapped once per instance. The
# instances of each module named in NKR_SHARED_MODULES are compared after
# elaboration, every identical body is replaced by one module, and that
# module is kept as a level of hierarchy so that ABC maps it once.

# Selections read brackets as patterns, so names are escaped
proc select_name {name} {
  return [string map {[ \\[ ] \\] * \\* ? \\?} $name]
}

# Auto names carry a counter that runs over the whole design and the dump
# is sorted by name, so the numbers are dropped and the lines sorted before
# two bodies are compared. Connections between auto-named objects are then
# not compared, which is enough for instances of one source, whose
# parameters show in widths, constants and public names.
proc module_body {module} {
  set text [tee -q -s result.string dump =[select_name $module]]
  regsub -all -line {^\s*module .*$} $text {} text
  regsub -all {\$[0-9]+} $text {$#} text
  return [join [lsort [split $text "\n"]] "\n"]
}

set shared_modules [env_var_or_empty NKR_SHARED_MODULES]
set shared_report  [open $::env(REPORTS_DIR)/synth_shared_modules.txt w]

foreach base $shared_modules {
  set instances {}
  foreach module [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"] {
    if {[string match "${base}\$*" $module]} {
      lappend instances $module
    }
  }
  if {[llength $instances] == 0} {
    error "NKR_SHARED_MODULES names $base, which has no instance in $::env(DESIGN_NAME)"
  }

  # Submodules of an instance are named after its path, so they are
  # flattened into it before the bodies are compared, without the scope
  # cells that would carry those names. The flow flattens them into the kept
  # module in any case.
  foreach module $instances {
    flatten -noscopeinfo =[select_name $module]
  }

  # One module for every distinct body
  set kept {}
  foreach module $instances {
    set body [module_body $module]
    if {[dict exists $kept $body]} {
      chtype -set [dict get $kept $body] t:[select_name $module]
      delete =[select_name $module]
    } else {
      dict set kept $body $module
      setattr -mod -set keep_hierarchy 1 =[select_name $module]
    }
  }

  set line [format "%-24s %6d instances %4d modules" $base [llength $instances] \
    [dict size $kept]]
  puts "NKR_SHARED $line"
  puts $shared_report $line
}
close $shared_report

hierarchy -check -top $::env(DESIGN_NAME)
