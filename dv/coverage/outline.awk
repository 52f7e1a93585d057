# Copy a testbench file with each task kept out of line in the coverage build
#
# Run as: awk -f outline.awk FILE FILE. The first pass finds the tasks that
# call a test hook of the design, which loads state through a nonblocking
# event and must therefore stay inside the calling process, so those tasks
# and every run dispatcher are left to be inlined.

function task_name(line, name) {
  name = line
  sub(/^[ \t]*task[ \t]+automatic[ \t]+/, "", name)
  sub(/[ \t(;].*$/, "", name)
  return name
}

FNR == NR {
  if ($0 ~ /^[ \t]*task[ \t]+automatic/) current = task_name($0)
  if ($0 ~ /^[ \t]*endtask/) current = ""
  if (current != "" && $0 ~ /preset_epoch\(/) inline_only[current] = 1
  next
}

/^[ \t]*task[ \t]+automatic/ {
  name = task_name($0)
  header = !(name == "run" || name in inline_only)
}

{ print }

header && /\)[ \t]*;[ \t]*(\/\/.*)?$/ {
  print "    /*verilator no_inline_task*/"
  header = 0
  next
}

header && /^[ \t]*task[ \t]+automatic[^(]*;[ \t]*$/ {
  print "    /*verilator no_inline_task*/"
  header = 0
}
