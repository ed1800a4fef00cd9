# Black boxes are made after elaboration, one per instance, because a black
# box made from the source is elaborated once and gives every instance the
# port widths of the first.
foreach module $::env(TBR_BLACKBOXES) {
  blackbox "$module\$*"
}
