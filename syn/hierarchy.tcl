# SHARED MODULES
# The slang frontend writes one module per instance. Instances whose bodies are equal apart from
# names are mapped onto one module here. The modules in PLT_KEEP_MODULES then stay apart from
# their parents, so each of their bodies is synthesized once and the three configuration voters
# are never merged. A kept module may hold other kept modules (plt_mask holds plt_mask_bank), and
# every module that is not kept is flattened into its nearest kept parent. The flow links the
# netlist flat and joins the kept levels with "/", so a cell name starts with the instance names
# of its kept parents (u_ctl/u_cfg_tmr.u_vote0/).

# Bodies are compared with the private names numbered per module and without source locations.
# The numbering is done on a saved copy, so the netlist keeps the names yosys gave it.
proc body_keys {modules} {
  design -save plt_named
  yosys rename -enumerate -pattern plt_compare_%
  set keys [dict create]
  foreach module $modules {
    set text [tee -q -s result.string dump =$module]
    set text [regsub -all -line {^\s*attribute \\src .*$} $text {}]
    dict set keys $module [regsub -line {^module \S+$} $text {}]
  }
  design -load plt_named
  return $keys
}

proc module_names {} {
  return [split [string trim [tee -q -s result.string select -list-mod *]] \n]
}

# Repeated until nothing merges, because a parent compares equal only once its children are mapped.
set merged 1
while {$merged} {
  set merged 0
  set bodies [dict create]
  foreach module [module_names] {
    if {[string first \$ $module] < 0} {
      continue
    }
    dict lappend bodies [string range $module 0 [string first \$ $module]-1] $module
  }
  set keys [body_keys [concat {*}[dict values $bodies]]]
  dict for {base modules} $bodies {
    set first [dict create]
    foreach module $modules {
      set key [dict get $keys $module]
      if {![dict exists $first $key]} {
        dict set first $key $module
      } else {
        chtype -map $module [dict get $first $key]
        delete =$module
        set merged 1
      }
    }
  }
}

# A base left with one body takes its plain name.
set bodies [dict create]
foreach module [module_names] {
  if {[string first \$ $module] > 0} {
    dict lappend bodies [string range $module 0 [string first \$ $module]-1] $module
  }
}
dict for {base modules} $bodies {
  if {[llength $modules] == 1 && $base ni [module_names]} {
    yosys rename [lindex $modules 0] $base
    chtype -map [lindex $modules 0] $base
  }
}

foreach base $::env(PLT_KEEP_MODULES) {
  set modules [lsearch -all -inline -glob [module_names] $base]
  lappend modules {*}[lsearch -all -inline -glob [module_names] "$base\$*"]
  if {[llength $modules] == 0} {
    puts "PLT_KEEP_MODULES names $base, which is not in the design"
    continue
  }
  foreach module $modules {
    setattr -mod -set keep_hierarchy 1 =$module
  }
}
