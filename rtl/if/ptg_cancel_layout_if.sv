interface ptg_cancel_layout_if;
  import ptg_pkg::*;

  // entries a cancel is built from, read in the active bank, returned exactly
  // CANCEL_LAYOUT_LATENCY cycles after the request
  logic                           request;
  logic [      SESSION_WIDTH-1:0] session;
  logic                           response;
  logic [       LAYOUT_WIDTH-1:0] layout;
  cancel_image_t                  image;
  template_t                      cancel_template;

  modport builder(
      output request,
      output session,
      input response,
      input layout,
      input image,
      input cancel_template
  );
  modport control(
      input request,
      input session,
      output response,
      output layout,
      output image,
      output cancel_template
  );
endinterface
