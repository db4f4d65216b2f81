# Metal5 as the extraction of the routed meter gives it. A fit of the
# extracted capacitance of its 34,051 routed nets of 20 um and longer
# against their length on each layer gave 0.144 fF/um outside the macros and
# 0.134 fF/um over them. Metal2 to Metal4 came within 18% of the platform's
# values and keep them.
set_layer_rc -layer Metal5 -capacitance 1.44E-04
