# Proof tasks of the equalizer slice, run by formal/formal.mk
# The longest tasks come first, so that they start at once under make -j.
FORMAL_JOBS_bceq := \
  out.drain out.watch out.watch4 adapt.cover adapt.held adapt.held4 \
  adapt.update adapt.update4 \
  out.credit out.credit4 out.cover \
  regs.prove regs.prove4 regs.cover \
  in.prove in.prove4 in.release in.release4 in.cover
