# memory pool of the verilator builds
# The CI suites and the mutant rows build side by side, and without a pool their C++ compilers
# together outgrow the memory and get killed. Each build holds its measured peak in one-gigabyte
# slots of the machine's memory less MEMORY_RESERVE_GB, kept for the simulations and models
# that run beside the builds. Slots are taken all or none under a guard lock, so two builds
# never each hold part of what the other waits for.

memory_fds=()

take_memory() {
  local need=$1
  local dir=build/locks
  local total slots guard fd slot
  total=$(awk '/^MemTotal:/ { print int($2 / 1048576) }' /proc/meminfo)
  slots=$((total - ${MEMORY_RESERVE_GB:-8}))
  ((slots < 1)) && slots=1
  ((need > slots)) && need=$slots
  mkdir -p "$dir"
  while true; do
    exec {guard}>"$dir/memory_guard"
    flock "$guard"
    memory_fds=()
    for ((slot = 1; slot <= slots && ${#memory_fds[@]} < need; slot++)); do
      exec {fd}>"$dir/memory_$slot"
      if flock -n "$fd"; then
        memory_fds+=("$fd")
      else
        exec {fd}>&-
      fi
    done
    exec {guard}>&-
    ((${#memory_fds[@]} == need)) && return 0
    release_memory
    sleep 2
  done
}

release_memory() {
  local fd
  for fd in "${memory_fds[@]}"; do
    exec {fd}>&-
  done
  memory_fds=()
}
