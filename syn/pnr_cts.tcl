# the flow stops hold repair at a fifth of the design in buffers, and every
# registered input needs more, because its minimum input delay credits no
# clock latency at the partner flop
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
