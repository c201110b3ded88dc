repair_timing -hold -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
