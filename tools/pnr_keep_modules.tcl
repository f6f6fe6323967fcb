# Keep kept modules' ports through layout

# Set before any step of each stage, as the router reads it when a step starts
set_opt_config -keep_module_ports 1
