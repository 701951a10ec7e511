function automatic bit same_bits(bit x[], bit y[]);
  if (x.size() != y.size()) return 1'b0;
  foreach (x[i]) if (x[i] != y[i]) return 1'b0;
  return 1'b1;
endfunction

function automatic bit metric_agrees(fth_code c, int stored[], fth_dec_result result);
  bit [31:0] entries[$];
  int total;
  if (!(result.code inside {HYP_DETECTED, HYP_THRESHOLD})) return 1'b1;
  fth_dec_model::compile(c, entries);
  total = path_metric(c, stored, result.cbits, entries);
  return (total >= PM_MAX) ? result.metric == PM_MAX : result.metric == total;
endfunction

function automatic void noisy_llrs(bit coded[], real snr_db, output int llr[]);
  real sigma;
  sigma = $sqrt(1.0 / (2.0 * (10.0 ** (snr_db / 10.0))));
  llr   = new[coded.size()];
  foreach (coded[k]) begin
    real first;
    real second;
    real y;
    int  level;
    first = (real'($urandom) + 1.0) / 4294967297.0;
    second = real'($urandom) / 4294967296.0;
    y = (coded[k] ? -1.0 : 1.0) +
        sigma * $sqrt(-2.0 * $ln(first)) * $cos(6.283185307179586 * second);
    level = $rtoi((y >= 0.0) ? 8.0 * y + 0.5 : 8.0 * y - 0.5);
    llr[k] = (level > 31) ? 31 : (level < -32) ? -32 : level;
  end
endfunction

function automatic string bit_text(bit bits[]);
  string text;
  text = "";
  foreach (bits[i]) text = {text, bits[i] ? "1" : "0"};
  return text;
endfunction
