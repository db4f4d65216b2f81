// ECC REPORTS OF INJECTED ROWS
// The including testbench declares row_key() and ecc, the last report of
// the unit.
int unsigned inject_kind[string];  // 1 correctable, 2 uncorrectable
int unsigned ecc_seen[string];

function automatic void ecc_event();
  string key;
  key = row_key(ecc.tbl, ecc.index);
  if (!inject_kind.exists(key)) begin
    fail($sformatf("ECC event %0b/%0b on %s, no error injected there", ecc.corr, ecc.uncorr, key));
    return;
  end
  check(ecc.corr != ecc.uncorr, $sformatf("ECC event on %s sets both kinds", key));
  if (inject_kind[key] == 1) begin
    check(ecc.corr, $sformatf("uncorrectable ECC event on %s, one bit injected", key));
  end else begin
    check(ecc.uncorr, $sformatf("correctable ECC event on %s, two bits injected", key));
  end
  if (!ecc_seen.exists(key)) ecc_seen[key] = 0;
  ecc_seen[key]++;
endfunction
