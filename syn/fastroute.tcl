# GLOBAL ROUTING LAYERS
# As the platform's own settings, with one more adjustment on M4, where the macro pins are. The
# global router then leaves more of M4 free near the macros, for the detailed router to keep the
# end-of-line spacing there.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.25
set_global_routing_layer_adjustment M4 $::env(M4_ROUTING_ADJUSTMENT)
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
