# Fanout buffer trees before placement

# Buffer every signal net above the fanout limit in trees of BUFx4f. ABC
# buffers the nets it maps, but not flop outputs that fan out across kept
# modules or into macro pins. repair_design is not used, because before
# placement it took 13 minutes on the 32,000 cells of tky_lq_viol alone.
# The clock stays ideal.
proc buffer_wide_nets { block max_fanout } {
  set added 0
  set failed {}
  for {set level 0} {$level < 4} {incr level} {
    set wide {}
    foreach net [$block getNets] {
      if {[$net getName] == "clk" || [$net getSigType] != "SIGNAL" ||
        [lsearch -exact $failed [$net getName]] >= 0} {
        continue
      }
      set count 0
      foreach iterm [$net getITerms] {
        if {[$iterm isInputSignal]} {
          incr count
        }
      }
      if {$count > $max_fanout} {
        lappend wide [$net getName]
      }
    }
    puts "buffer level $level: [llength $wide] nets above a fanout of $max_fanout"
    if {[llength $wide] == 0} {
      break
    }
    foreach net_name $wide {
      set net [get_nets -quiet $net_name]
      set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
      if {[llength $net] != 1 || [llength $loads] <= $max_fanout} {
        puts "could not find the loads of $net_name"
        lappend failed $net_name
        continue
      }
      for {set first 0} {$first < [llength $loads]} {incr first $max_fanout} {
        set pins [lrange $loads $first [expr {$first + $max_fanout - 1}]]
        insert_buffer -buffer_cell BUFx4f_ASAP7_75t_R -net $net -load_pins $pins \
          -buffer_name "fanout_buf_$added" -net_name "fanout_net_$added"
        incr added
      }
    }
  }
  puts "added $added fanout buffers, [llength $failed] nets left unbuffered"
}
