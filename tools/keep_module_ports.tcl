# Kept modules get no new ports in layout, so each part can be proved at the
# ports of its own RTL. The setting is stored in the design and holds for
# every later step.
set_opt_config -keep_module_ports 1
