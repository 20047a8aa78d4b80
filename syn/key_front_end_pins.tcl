# Clock pin of key_front_end on the left edge at the middle of the standard cell band
set_io_pin_constraint -pin_names {clk} -region left:195-208
