// age order, modulo 2**AGE_W; no local variable, so every call elaborates as plain logic
function automatic age_younger;
  input [AGE_W-1:0] a;
  input [AGE_W-1:0] b;
  begin
    age_younger = (a != b) && (((a - b) & {1'b1, {(AGE_W - 1) {1'b0}}}) == {AGE_W{1'b0}});
  end
endfunction
