# Reset pins timed from placement on

# Take off the exception of the SDC that kept the unbuffered reset nets untimed
unset_path_exceptions -to [all_registers -async_pins]
puts "time_resets: [llength [all_registers -async_pins]] reset pins timed from placement on"
