# reads make's database (make -pq) and writes the prerequisites of the wanted run targets to
# inputs, those named in TEST_LONG_INPUTS also to long in the order of that list, and "long test"
# lines to order, long being 1 for a test with such an input
BEGIN {
  count = split(tests, list, " ")
  for (i = 1; i <= count; i++) wanted["run-" list[i]] = list[i]
  count = split(shared, list, " ")
  for (i = 1; i <= count; i++) skipped[list[i]] = 1
}

# the variables come before the rules in the database
/^TEST_LONG_INPUTS :?= / {
  for (i = 3; i <= NF; i++) longest[$i] = ++listed
  next
}

/^run-[^ :]+:/ {
  name = substr($1, 1, length($1) - 1)
  if (!(name in wanted) || (name in seen)) next
  seen[name] = 1
  slow = 0
  for (i = 2; i <= NF; i++) {
    if ($i == "|" || ($i in skipped)) continue
    print $i > inputs
    if ($i in longest) {
      used[longest[$i]] = $i
      slow = 1
    }
  }
  print slow, wanted[name] > order
}

END {
  for (i = 1; i <= listed; i++) if (i in used) print used[i] > long
}
