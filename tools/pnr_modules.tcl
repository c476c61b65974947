# Kept modules of the layout

# Give the netlist's modules no new ports and build the copies of a module
# alike, so that each table that synthesis kept apart stays one module with
# the ports of its RTL
set_opt_config -keep_module_ports 1 -share_modules 1
