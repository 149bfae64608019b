# Instances less fill, tap, end-cap and spacer cells
proc logic_cell_count {block} {
  set count 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP CORE_SPACER}} {
      incr count
    }
  }
  return $count
}
