# the flow stops hold repair at a fifth of the design in buffers, which a
# unit with many registered inputs can need, because the minimum input
# delay credits only part of the partner flop's clock latency
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
