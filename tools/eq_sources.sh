# =============================================================================
# eq_sources.sh
# Source list of one tree for the RTL proofs
# =============================================================================

# packages first, then every unit but the tops
sources() {
  local rtl=$1/rtl
  echo "$rtl/urn_tdmr_pkg.sv" "$rtl/urn_farrow_coef_pkg.sv"
  for f in "$rtl"/urn_*.sv; do
    case $(basename "$f") in
      *_pkg.sv|urn_tdmr_core.sv|urn_tdmr3.sv|urn_tdmr2.sv) ;;
      *) echo "$f" ;;
    esac
  done
}
