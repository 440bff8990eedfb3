# Reset tree timing

# Time recovery and removal from here on
unset_path_exceptions -to [all_registers -async_pins]
puts "reset tree: recovery and removal are timed"
