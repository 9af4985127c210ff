# =============================================================================
# rdn_step_delay.il : one-bit delay by one global proof step
# =============================================================================
module \rdn_step_delay
  wire input 1 \d
  wire output 2 \q
  cell $ff $step
    parameter \WIDTH 1
    connect \D \d
    connect \Q \q
  end
end
