# Kept modules keep their ports through every repair of the layout
if {[env_var_equals OPENROAD_HIERARCHICAL 1]} {
  set_opt_config -keep_module_ports 1
}
