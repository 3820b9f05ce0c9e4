# recovery and removal are timed from placement on, once the reset tree is buffered
unset_path_exceptions -to [all_registers -async_pins]
