// Datapath overflow flags gathered by control.
interface rdm_overflow_if;
  logic chan_flag;
  logic pwr_flag;
  logic tim_flag;
  logic ddet_flag;
  logic frm_flag;
  logic dec_flag;
  logic out_flag;

  modport chan(output chan_flag);
  modport pwr(output pwr_flag);
  modport tim(output tim_flag);
  modport ddet(output ddet_flag);
  modport frm(output frm_flag);
  modport dec(output dec_flag);
  modport out(output out_flag);
  modport ctrl(
      input chan_flag,
      input pwr_flag,
      input tim_flag,
      input ddet_flag,
      input frm_flag,
      input dec_flag,
      input out_flag
  );
endinterface
