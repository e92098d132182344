# The resets are buffered now, so the asynchronous pins are timed from here on.
unset_path_exceptions -to [all_registers -async_pins]
